// APB4 master with wait-state checks
module acf_tb_apb_master (
    input  logic        clk,
    output logic [11:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);

  localparam int WAIT_UNCHECKED = 3;
  localparam int MAX_WAIT = 64;

  int errors;
  int checks;

  initial begin
    errors = 0;
    checks = 0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Bus signals change one time step after the rising edge the caller resumed on. Blocking
  // assignments after that step cannot race the edge, and they keep their order where one
  // transfer ends and the next begins, which nonblocking ones from two tasks did not in Verilator.
  localparam int DRIVE_DELAY = 1;

  // Setup phase, started after a rising edge
  task automatic setup(input logic [11:0] addr, input logic write, input logic [31:0] data,
                       input logic [3:0] strb);
    #(DRIVE_DELAY);
    paddr = addr;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    pwdata = write ? data : $urandom();
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom());
  endtask

  // Access phase until PREADY, started right after the edge that ended the setup phase; the
  // wait states seen are checked against the register's
  task automatic access (input int wait_states, output logic [31:0] data, output logic error);
    int waited = 0;
    #(DRIVE_DELAY);
    penable = 1'b1;
    forever begin
      @(posedge clk);
      if (pready) break;
      waited++;
      if (waited > MAX_WAIT) begin
        errors++;
        $error("APB access to %03h: no PREADY after %0d cycles", paddr, MAX_WAIT);
        break;
      end
    end
    data  = prdata;
    error = pslverr;
    if (wait_states != WAIT_UNCHECKED) begin
      checks++;
      if (waited != wait_states) begin
        errors++;
        $error("APB access to %03h: %0d wait states, expected %0d", paddr, waited, wait_states);
      end
    end
    #(DRIVE_DELAY);
    psel = 1'b0;
    penable = 1'b0;
    pwdata = $urandom();
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       input int wait_states, output logic error);
    logic [31:0] unused;
    setup(addr, 1'b1, data, strb);
    @(posedge clk);
    access (wait_states, unused, error);
  endtask

  task automatic read(input logic [11:0] addr, input int wait_states, output logic [31:0] data,
                      output logic error);
    setup(addr, 1'b0, '0, '0);
    @(posedge clk);
    access (wait_states, data, error);
  endtask

endmodule
