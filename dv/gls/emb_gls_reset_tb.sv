// Gate-level reset testbench

`timescale 1ns / 1ps

module emb_gls_reset_tb;

  localparam int NumPorts = `EMB_NUM_PORTS;
  localparam int NumClasses = 4;
  localparam int BeatWidth = 256;
  localparam real ClockPeriod = 2.604;

  // rst_ni is held low for ResetCycles, checks start KnownFrom cycles into reset
  // and run PostCycles past cycle 0
  localparam int ResetCycles = 8;
  localparam int KnownFrom = 3;
  localparam int PostCycles = 64;

  // ID register of this version
  localparam logic [11:0] IdAddress = 12'h000;
  localparam logic [31:0] IdValue = 32'h454D_0108;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  logic [NumPorts-1:0] s_axis_tvalid_i = '0;
  logic [NumPorts-1:0] s_axis_tready_o;
  logic [NumPorts*BeatWidth-1:0] s_axis_tdata_i = '0;
  logic [NumPorts-1:0] s_axis_tlast_i = '0;
  logic [NumPorts*NumClasses-1:0] ingress_xoff_o;
  logic [NumPorts-1:0] m_axis_tvalid_o;
  logic [NumPorts-1:0] m_axis_tready_i = '1;
  logic [NumPorts*BeatWidth-1:0] m_axis_tdata_o;
  logic [NumPorts-1:0] m_axis_tlast_o;
  logic [NumPorts-1:0] m_axis_tuser_o;
  logic [NumPorts*NumClasses-1:0] egress_xoff_i = '0;
  logic psel_i = 1'b0;
  logic penable_i = 1'b0;
  logic pwrite_i = 1'b0;
  logic [11:0] paddr_i = '0;
  logic [31:0] pwdata_i = '0;
  logic [3:0] pstrb_i = '0;
  logic [2:0] pprot_i = '0;
  logic [31:0] prdata_o;
  logic pready_o;
  logic pslverr_o;
  logic irq_o;
  logic irq_fatal_o;

  int errors = 0;

  always #(ClockPeriod / 2) clk_i = ~clk_i;

  emb_cioq dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i(s_axis_tdata_i),
      .s_axis_tlast_i(s_axis_tlast_i),
      .ingress_xoff_o(ingress_xoff_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o(m_axis_tdata_o),
      .m_axis_tlast_o(m_axis_tlast_o),
      .m_axis_tuser_o(m_axis_tuser_o),
      .egress_xoff_i(egress_xoff_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .irq_o(irq_o),
      .irq_fatal_o(irq_fatal_o)
  );

  task automatic fail(input string phase, input int cycle, input string message);
    errors++;
    if (errors <= 20) $display("gls-reset: FAIL %s cycle %0d: %s", phase, cycle, message);
  endtask

  // Check that a group of outputs is known and, unless known_only is set,
  // equal to value
  task automatic check(input string phase, input int cycle, input string name,
                       input logic [NumPorts*BeatWidth-1:0] seen, input int width,
                       input logic [NumPorts*BeatWidth-1:0] value, input bit known_only);
    logic [NumPorts*BeatWidth-1:0] mask;
    mask = (width == NumPorts * BeatWidth) ? '1 : ({{(NumPorts * BeatWidth - 1) {1'b0}}, 1'b1} << width) - 1;
    if ($isunknown(seen & mask)) begin
      fail(phase, cycle, $sformatf("%s is %h, not known", name, seen & mask));
    end else if (!known_only && ((seen & mask) !== (value & mask))) begin
      fail(phase, cycle, $sformatf("%s is %h, expected %h", name, seen & mask, value & mask));
    end
  endtask

  // Check every control output of one cycle. In reset, ready and valid are low;
  // out of reset, every input is ready and nothing is sent while no cell is in
  // the core.
  task automatic check_controls(input string phase, input int cycle, input bit in_reset);
    check(phase, cycle, "s_axis_tready_o", s_axis_tready_o, NumPorts, in_reset ? '0 : '1, 1'b0);
    check(phase, cycle, "ingress_xoff_o", ingress_xoff_o, NumPorts * NumClasses, '0, 1'b0);
    check(phase, cycle, "m_axis_tvalid_o", m_axis_tvalid_o, NumPorts, '0, 1'b0);
    check(phase, cycle, "m_axis_tlast_o", m_axis_tlast_o, NumPorts, '0, 1'b1);
    check(phase, cycle, "m_axis_tuser_o", m_axis_tuser_o, NumPorts, '0, 1'b0);
    check(phase, cycle, "pready_o", pready_o, 1, '0, !in_reset);
    check(phase, cycle, "pslverr_o", pslverr_o, 1, '0, 1'b1);
    check(phase, cycle, "irq_o", irq_o, 1, '0, 1'b0);
    check(phase, cycle, "irq_fatal_o", irq_fatal_o, 1, '0, 1'b0);
  endtask

  // Inputs change a quarter cycle after the rising edge, and outputs are
  // sampled a quarter cycle before the next one
  task automatic next_cycle();
    @(posedge clk_i);
    #(ClockPeriod / 4);
  endtask

  task automatic sample();
    #(ClockPeriod / 2);
  endtask

  initial begin
    $display("gls-reset: %0d ports, reset held %0d cycles, checks from reset cycle %0d to cycle %0d",
             NumPorts, ResetCycles, KnownFrom, PostCycles);

    // Hold reset with the clock running
    for (int cycle = 0; cycle < ResetCycles; cycle++) begin
      next_cycle();
      sample();
      if (cycle >= KnownFrom) check_controls("reset", cycle, 1'b1);
    end

    // Release reset, which the synchronizer holds for two more cycles
    next_cycle();
    rst_ni = 1'b1;
    sample();
    check_controls("release", 0, 1'b1);
    next_cycle();
    sample();
    check_controls("release", 1, 1'b1);

    // Cycle 0 is the APB setup phase of a read of ID
    next_cycle();
    psel_i = 1'b1;
    paddr_i = IdAddress;
    sample();
    check_controls("cycle", 0, 1'b0);

    // Access phase completes with the reset value
    next_cycle();
    penable_i = 1'b1;
    sample();
    check_controls("cycle", 1, 1'b0);
    check("access", 1, "pready_o", pready_o, 1, 1'b1, 1'b0);
    check("access", 1, "pslverr_o", pslverr_o, 1, 1'b0, 1'b0);
    check("access", 1, "prdata_o", prdata_o, 32, IdValue, 1'b0);

    // Idle from cycle 2
    next_cycle();
    psel_i = 1'b0;
    penable_i = 1'b0;
    sample();
    check_controls("cycle", 2, 1'b0);
    for (int cycle = 3; cycle <= PostCycles; cycle++) begin
      next_cycle();
      sample();
      check_controls("cycle", cycle, 1'b0);
    end

    if (errors == 0) begin
      $display("gls-reset: PASS, every control output known and at its specified value");
      $finish;
    end
    $display("gls-reset: FAILED with %0d errors", errors);
    $fatal(1);
  end

endmodule
