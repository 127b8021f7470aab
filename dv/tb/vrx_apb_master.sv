// APB4 master
module vrx_apb_master (
    input  logic        clk,
    output logic        s_apb_psel,
    output logic        s_apb_penable,
    output logic        s_apb_pwrite,
    output logic [11:0] s_apb_paddr,
    output logic [31:0] s_apb_pwdata,
    output logic [ 3:0] s_apb_pstrb,
    output logic [ 2:0] s_apb_pprot,
    input  logic [31:0] s_apb_prdata,
    input  logic        s_apb_pready,
    input  logic        s_apb_pslverr
);

  int error_count = 0;
  string first_error = "";
  int access_count = 0;

  // Cycle of the setup phase and of the completing edge of the last access
  longint unsigned cycle;
  longint unsigned setup_cycle = 0;
  longint unsigned done_cycle = 0;

  initial begin
    cycle = 0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = '0;
    s_apb_pprot = '0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void note_error(string text);
    if (error_count == 0) first_error = text;
    error_count++;
  endfunction

  // Return the bus to idle after an access was abandoned
  function automatic void idle();
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
  endfunction

  // One access, setup phase from the next edge
  task automatic access (input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int wait_states;

    @(posedge clk);
    setup_cycle = cycle;
    s_apb_psel <= 1'b1;
    s_apb_penable <= 1'b0;
    s_apb_pwrite <= write;
    s_apb_paddr <= addr;
    s_apb_pwdata <= write ? wdata : 32'h0;
    s_apb_pstrb <= write ? strb : 4'h0;
    // PPROT is ignored by the block, so every value is exercised in turn.
    s_apb_pprot <= 3'(access_count);
    access_count++;

    @(posedge clk);
    s_apb_penable <= 1'b1;

    wait_states = 0;
    forever begin
      @(posedge clk);
      if (s_apb_pready) break;
      wait_states++;
    end
    done_cycle = cycle;
    rdata = s_apb_prdata;
    slverr = s_apb_pslverr;
    if (wait_states != 0)
      note_error($sformatf(
                 "APB %s 0x%03h: PREADY low for %0d access cycles",
                 write ? "write" : "read",
                 addr,
                 wait_states
                 ));

    s_apb_psel <= 1'b0;
    s_apb_penable <= 1'b0;
    s_apb_pwrite <= 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       input bit expect_error);
    logic [31:0] unused_rdata;
    logic slverr;
    access (1'b1, addr, data, strb, unused_rdata, slverr);
    if (slverr !== expect_error)
      note_error($sformatf(
                 "APB write 0x%03h data 0x%08h: PSLVERR expected %0d observed %0d",
                 addr,
                 data,
                 expect_error,
                 slverr
                 ));
  endtask

  task automatic read(input logic [11:0] addr, input bit expect_error, output logic [31:0] data);
    logic slverr;
    access (1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr !== expect_error)
      note_error($sformatf(
                 "APB read 0x%03h: PSLVERR expected %0d observed %0d", addr, expect_error, slverr));
    else if (expect_error && data !== 32'h0)
      note_error($sformatf("APB read 0x%03h: PSLVERR with PRDATA 0x%08h, expected zero", addr, data
                 ));
  endtask

endmodule
