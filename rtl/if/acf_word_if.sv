// Word stream with job fields, highest degree first
interface acf_word_if #(
    parameter int unsigned WIDTH = acf_pkg::WORD_WIDTH
);
  import acf_pkg::*;

  logic                             valid;
  logic                             ready;
  logic       [          WIDTH-1:0] data;
  logic       [          WIDTH-1:0] raw;
  logic                             first;
  logic                             last;
  word_meta_t                       meta;
  logic       [BIT_COUNT_WIDTH-1:0] count;
  logic       [BIT_COUNT_WIDTH-1:0] up;

  modport source(
      output valid,
      input ready,
      output data,
      output raw,
      output first,
      output last,
      output meta,
      output count,
      output up
  );

  modport sink(
      input valid,
      output ready,
      input data,
      input raw,
      input first,
      input last,
      input meta,
      input count,
      input up
  );

  modport monitor(
      input valid,
      input ready,
      input data,
      input raw,
      input first,
      input last,
      input meta,
      input count,
      input up
  );
endinterface
