// Reset from unknown state, on the synthesized netlist in Icarus
`timescale 1ps / 1ps

module vrx_gate_reset_tb;

  localparam int HalfPeriod = 833;
  localparam int ResetCycles = 16;
  localparam int IdleCycles = 64;
  localparam logic [31:0] IdValue = 32'h5652_5801;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [47:0] s_axis_tdata;
  logic [ 2:0] s_axis_tuser;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [63:0] m_axis_tdata;
  logic [ 7:0] m_axis_tkeep;
  logic        m_axis_tlast;
  logic [ 2:0] m_axis_tid;
  logic [ 1:0] m_axis_tuser;
  logic        s_apb_psel;
  logic        s_apb_penable;
  logic        s_apb_pwrite;
  logic [11:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [ 3:0] s_apb_pstrb;
  logic [ 2:0] s_apb_pprot;
  logic [31:0] s_apb_prdata;
  logic        s_apb_pready;
  logic        s_apb_pslverr;
  logic        irq;

  int          errors = 0;
  string       first_error = "";

  always #HalfPeriod clk = ~clk;

  vrx_top_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tid   (m_axis_tid),
      .m_axis_tuser (m_axis_tuser),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

  // Control outputs, unknown or floating bits included
  wire [18:0] control = {
    s_axis_tready,
    m_axis_tvalid,
    m_axis_tlast,
    m_axis_tkeep,
    m_axis_tid,
    m_axis_tuser,
    s_apb_pready,
    s_apb_pslverr,
    irq
  };

  function automatic void fail(string text);
    if (errors == 0) first_error = text;
    errors++;
    $display("ERROR %0t: %s", $time, text);
  endfunction

  task automatic check_known(string phase);
    if ($isunknown(control)) begin
      fail($sformatf("%s: control output unknown: tready %b tvalid %b tlast %b tkeep %b tid %b tuser %b pready %b pslverr %b irq %b",
                     phase, s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tkeep, m_axis_tid,
                     m_axis_tuser, s_apb_pready, s_apb_pslverr, irq));
    end
  endtask

  initial begin
    logic [31:0] read_data;

    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    m_axis_tready = 1'b1;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = '0;
    s_apb_pprot = '0;

    // In reset the ready, valid and interrupt outputs are low
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    check_known("in reset");
    if (s_axis_tready !== 1'b0 || m_axis_tvalid !== 1'b0 || s_apb_pready !== 1'b0 || irq !== 1'b0) begin
      fail("in reset: s_axis_tready, m_axis_tvalid, s_apb_pready or irq is not low");
    end

    // Idle after reset
    rst_n = 1'b1;
    repeat (IdleCycles) begin
      @(negedge clk);
      check_known("idle after reset");
    end

    // One read of ID, setup and access phase
    s_apb_psel = 1'b1;
    s_apb_paddr = 12'h000;
    @(negedge clk);
    check_known("APB setup phase");
    s_apb_penable = 1'b1;
    #1;
    check_known("APB access phase");
    if (s_apb_pready !== 1'b1 || s_apb_pslverr !== 1'b0) begin
      fail($sformatf("APB read of ID: pready %b pslverr %b", s_apb_pready, s_apb_pslverr));
    end
    read_data = s_apb_prdata;
    if (read_data !== IdValue) fail($sformatf("APB read of ID returned %h", read_data));
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    repeat (8) begin
      @(negedge clk);
      check_known("after the APB read");
    end

    if (errors == 0) $display("TEST PASSED gate_reset");
    else $display("TEST FAILED gate_reset: %0d errors, first: %s", errors, first_error);
    $finish;
  end

endmodule
