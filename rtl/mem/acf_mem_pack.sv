// Staging packer: turns a job's step-ordered groups of 16 hard decisions into 32-bit words in wire
// format. Lane l of step i is virtual bit 16 i + 15 - l of a stream that has s + 1 shortened
// positions ahead of wire bit 0, so wire word w is virtual bits 32 w + s + 1 onwards. We keep the
// last two groups and take each word from the last three at an offset fixed per job, one word
// every two steps, with the partial tail word forced out at the job's last step.
module acf_mem_pack
  import acf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        group_valid,
    input group_t                      group,
    input word_meta_t                  meta,
    input logic       [LANE_COUNT-1:0] hard,

    output logic                         word_valid,
    output logic [REGION_ADDR_WIDTH-1:0] word_addr,
    output logic [       WORD_WIDTH-1:0] word_data,
    output logic                         word_last,
    input  logic                         word_take,

    output logic queue_overflow
);

  localparam int unsigned SPAN_WIDTH = 4 * LANE_COUNT;
  localparam int unsigned OFFSET_WIDTH = BIT_INDEX_WIDTH + 1;
  localparam int unsigned LEAD_WIDTH = POS_WIDTH;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_WIDTH = 2;

  typedef struct packed {
    logic [REGION_ADDR_WIDTH-1:0] addr;
    logic [WORD_WIDTH-1:0]        data;
    logic                         last;
  } staged_word_t;

  // Emission schedule, from the job's shortening
  logic [      LEAD_WIDTH-1:0] lead_bits;
  logic [      LEAD_WIDTH-1:0] first_step;
  logic [      LEAD_WIDTH-1:0] steps_on;
  logic [LANE_INDEX_WIDTH-1:0] lead_phase;
  logic [    OFFSET_WIDTH-1:0] offset;
  logic                        on_schedule;
  logic                        emit;
  logic [    OFFSET_WIDTH-1:0] emit_offset;

  // The word that ends at virtual bit 32 w + s + 32 is complete in step (32 w + s + 32) / 16.
  // Lines up every later word two steps on, and its first bit sits 1 to 16 bits into the span.
  assign lead_bits = meta.shortening + 1'b1;
  assign first_step = (lead_bits + LEAD_WIDTH'(WORD_WIDTH - 1)) >> LANE_INDEX_WIDTH;
  assign lead_phase = lead_bits[LANE_INDEX_WIDTH-1:0] - 1'b1;
  assign offset = OFFSET_WIDTH'(lead_phase) + 1'b1;
  assign steps_on = LEAD_WIDTH'(group.step) - first_step;
  assign on_schedule = LEAD_WIDTH'(group.step) >= first_step && !steps_on[0];

  // The last step always gives one word. Off schedule it is the partial tail, which starts 16 bits
  // further up. On schedule with a tail left over, the tail holds at most 15 parity bits that
  // are never read back, and we drop it so that no step gives two words.
  assign emit = group_valid && (on_schedule || group.last);
  assign emit_offset = on_schedule ? offset : offset + OFFSET_WIDTH'(LANE_COUNT);

  // Last two groups, in wire order
  logic [    2*LANE_COUNT-1:0] history;
  logic [      LANE_COUNT-1:0] wire_bits;
  logic [      SPAN_WIDTH-1:0] span;
  logic [WORD_INDEX_WIDTH-1:0] word_index;
  logic [      WORD_WIDTH-1:0] emit_data;

  assign wire_bits = {<<{hard}};
  assign span = {LANE_COUNT'(0), wire_bits, history};
  assign emit_data = WORD_WIDTH'(span >> emit_offset);

  always_ff @(posedge clk) begin
    if (group_valid) history <= {wire_bits, history[2*LANE_COUNT-1:LANE_COUNT]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_index <= '0;
    end else if (group_valid && group.first) begin
      word_index <= '0;
    end else if (emit) begin
      word_index <= word_index + 1'b1;
    end
  end

  // Two-word queue for the write port. Only the tail of one job and the first word of the next
  // can meet in it, since words are otherwise two steps apart.
  staged_word_t [      QUEUE_DEPTH-1:0] queue;
  logic         [QUEUE_COUNT_WIDTH-1:0] queue_count;
  staged_word_t                         incoming;
  logic                                 push;
  logic                                 pop;

  logic                                 unused_fields;
  assign unused_fields = ^{group.context_id, group.job, group.attempt, group.code,
                           group.from_channel, group.shortening, group.algorithm, group.tau8,
                           group.lambda8, group.group_base, group.lane_valid, meta.attempt,
                           meta.code, steps_on[LEAD_WIDTH-1:1]};

  assign incoming = '{addr: {meta.job, word_index}, data: emit_data, last: group.last};
  assign push = emit;
  assign pop = word_take && word_valid;
  assign queue_overflow = push && !pop && queue_count == QUEUE_COUNT_WIDTH'(QUEUE_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else begin
      queue_count <= queue_count + QUEUE_COUNT_WIDTH'(push) - QUEUE_COUNT_WIDTH'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) queue[0] <= queue[1];
    if (push) begin
      if (queue_count == '0 || (queue_count == 2'd1 && pop)) queue[0] <= incoming;
      else queue[1] <= incoming;
    end
  end

  assign word_valid = queue_count != '0;
  assign word_addr  = queue[0].addr;
  assign word_data  = queue[0].data;
  assign word_last  = queue[0].last;

endmodule
