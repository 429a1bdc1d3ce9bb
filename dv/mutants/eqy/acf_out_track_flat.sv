// acf_out_track with its bound interface as flat ports, for equivalence proofs
module acf_out_track_flat
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          cpl_handshake,
    input status_e                       cpl_status,
    input stage_e                        cpl_stage,
    input logic    [     SLOT_WIDTH-1:0] cpl_slot,
    input logic    [    LIMIT_WIDTH-1:0] cpl_limit,
    input logic                          cpl_stamp,
    input logic    [BIT_COUNT_WIDTH-1:0] cpl_corrected,
    input logic    [BIT_COUNT_WIDTH-1:0] cpl_up,

    input logic                     offset_write,
    input logic    [SLOT_WIDTH-1:0] offset_write_slot,
    input offset_t                  offset_write_value,

    input logic [BOUND_WIDTH-1:0] bound,
    input logic                   bound_write,
    input logic [BOUND_WIDTH-1:0] bound_value,

    output offset_t      [SLOT_COUNT-1:0] offset,
    output accumulator_t [SLOT_COUNT-1:0] accumulator,
    output logic         [SLOT_COUNT-1:0] stamp,
    output logic                          at_bound
);

  acf_track_if track ();

  assign track.bound = bound;
  assign track.bound_write = bound_write;
  assign track.bound_value = bound_value;

  acf_out_track u_track (
      .clk               (clk),
      .rst_n             (rst_n),
      .cpl_handshake     (cpl_handshake),
      .cpl_status        (cpl_status),
      .cpl_stage         (cpl_stage),
      .cpl_slot          (cpl_slot),
      .cpl_limit         (cpl_limit),
      .cpl_stamp         (cpl_stamp),
      .cpl_corrected     (cpl_corrected),
      .cpl_up            (cpl_up),
      .offset_write      (offset_write),
      .offset_write_slot (offset_write_slot),
      .offset_write_value(offset_write_value),
      .track             (track),
      .offset            (offset),
      .accumulator       (accumulator),
      .stamp             (stamp),
      .at_bound          (at_bound)
  );

endmodule
