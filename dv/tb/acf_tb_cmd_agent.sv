// Command agent: presents queued commands in order, with optional gaps
module acf_tb_cmd_agent (
    input  logic       clk,
    input  logic       rst_n,
    input  int         gap_percent,
    output logic       cmd_valid,
    input  logic       cmd_ready,
    output logic [7:0] cmd_tag,
    output logic [2:0] cmd_slot,
    output logic [1:0] cmd_reads,
    output logic [1:0] cmd_op,
    output int         current_job
);

  typedef struct packed {
    logic [31:0] job;
    logic [7:0]  tag;
    logic [2:0]  slot;
    logic [1:0]  reads;
    logic [1:0]  op;
  } command_t;

  command_t queue[$];
  command_t preload;
  logic preload_valid;
  logic in_reset;
  command_t direct;
  logic direct_valid;

  initial begin
    preload_valid = 1'b0;
    direct_valid = 1'b0;
    in_reset = 1'b0;
    cmd_valid = 1'b0;
    cmd_tag = '0;
    cmd_slot = '0;
    cmd_reads = '0;
    cmd_op = '0;
    current_job = -1;
  end

  task automatic present(input command_t entry);
    cmd_valid <= 1'b1;
    cmd_tag <= entry.tag;
    cmd_slot <= entry.slot;
    cmd_reads <= entry.reads;
    cmd_op <= entry.op;
    current_job <= int'(entry.job);
  endtask

  function automatic void push(input int job, input logic [7:0] tag, input logic [2:0] slot,
                               input logic [1:0] reads, input logic [1:0] op);
    command_t entry;
    entry.job = job;
    entry.tag = tag;
    entry.slot = slot;
    entry.reads = reads;
    entry.op = op;
    queue.push_back(entry);
  endfunction

  // A command to present in the first cycle after the reset that is being applied
  function automatic void push_after_reset(input int job, input logic [7:0] tag,
                                           input logic [2:0] slot, input logic [1:0] reads,
                                           input logic [1:0] op);
    preload.job = job;
    preload.tag = tag;
    preload.slot = slot;
    preload.reads = reads;
    preload.op = op;
    preload_valid = 1'b1;
  endfunction

  // A command presented from the next edge on with no gap, for steps timed against another port
  function automatic void present_next(input int job, input logic [7:0] tag, input logic [2:0] slot,
                                       input logic [1:0] reads, input logic [1:0] op);
    direct.job = job;
    direct.tag = tag;
    direct.slot = slot;
    direct.reads = reads;
    direct.op = op;
    direct_valid = 1'b1;
  endfunction

  function automatic logic idle();
    return queue.size() == 0 && !cmd_valid && !preload_valid && !direct_valid;
  endfunction


  always @(posedge clk) begin
    in_reset <= !rst_n;
    if (!rst_n) begin
      queue.delete();
      if (preload_valid) begin
        present(preload);
      end else begin
        cmd_valid   <= 1'b0;
        current_job <= -1;
      end
    end else if (preload_valid && in_reset) begin
      // Presented through the reset edges, so it is on the port in the first cycle after reset
      preload_valid = 1'b0;
      if (cmd_ready) begin
        cmd_valid   <= 1'b0;
        current_job <= -1;
      end
    end else if (!cmd_valid || cmd_ready) begin
      if (direct_valid) begin
        present(direct);
        direct_valid = 1'b0;
      end else if (queue.size() != 0 && $urandom_range(99) >= gap_percent) begin
        present(queue.pop_front());
      end else begin
        cmd_valid <= 1'b0;
        cmd_tag <= 8'($urandom());
        cmd_slot <= 3'($urandom());
        cmd_reads <= 2'($urandom());
        cmd_op <= 2'($urandom());
        current_job <= -1;
      end
    end
  end

endmodule
