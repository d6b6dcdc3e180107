// Gate-level reset and traffic testbench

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

  // Traffic after reset: class 3 strict and classes 0 to 2 in the deficit round
  // robin group with quanta 1, 2 and 3, every input sending to one output
  localparam logic [11:0] CtrlAddress = 12'h008;
  localparam logic [11:0] EgressModeAddress = 12'h12C;
  localparam logic [11:0] QuantumAddress = 12'h130;
  localparam logic [31:0] EgressModeValue = 32'h0000_0008;
  localparam logic [31:0] QuantumValue = 32'h0103_0201;
  localparam int TargetPort = 1;
  localparam int CellsPerInput = 8;
  localparam int BeatsPerCell = 8;
  localparam int CommitCycles = 24;
  localparam int TrafficCycles = 3000;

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
  logic [1:0] plane_fence_i = '0;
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
  int traffic_cycle;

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
      .plane_fence_i(plane_fence_i),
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

  // Check the outputs of a cycle with traffic: every control output known, data
  // known while it is valid, and no input stalled or paused
  task automatic check_traffic(input int cycle);
    for (int port = 0; port < NumPorts; port++) begin
      if (m_axis_tvalid_o[port] === 1'b1) begin
        check("traffic", cycle, $sformatf("m_axis_tdata_o[%0d]", port),
              m_axis_tdata_o >> (port * BeatWidth), BeatWidth, '0, 1'b1);
      end
    end
    check("traffic", cycle, "s_axis_tready_o", s_axis_tready_o, NumPorts, '1, 1'b0);
    check("traffic", cycle, "ingress_xoff_o", ingress_xoff_o, NumPorts * NumClasses, '0, 1'b0);
    check("traffic", cycle, "m_axis_tvalid_o", m_axis_tvalid_o, NumPorts, '0, 1'b1);
    check("traffic", cycle, "m_axis_tlast_o", m_axis_tlast_o, NumPorts, '0, 1'b1);
    check("traffic", cycle, "m_axis_tuser_o", m_axis_tuser_o, NumPorts, '0, 1'b0);
    check("traffic", cycle, "pready_o", pready_o, 1, '0, 1'b1);
    check("traffic", cycle, "pslverr_o", pslverr_o, 1, '0, 1'b1);
    check("traffic", cycle, "irq_o", irq_o, 1, '0, 1'b0);
    check("traffic", cycle, "irq_fatal_o", irq_fatal_o, 1, '0, 1'b0);
  endtask

  // CRC-32 of the first 12 header bytes, byte 0 in bits 7:0, as zlib computes it
  function automatic logic [31:0] header_crc(input logic [95:0] header);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int index = 0; index < 12; index++) begin
      crc = crc ^ {24'h0, header[8*index+:8]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // Beat of cell number cell_index of an input: a unicast header on beat 0
  // with the class and the sender in its user bytes, a pattern elsewhere
  function automatic logic [BeatWidth-1:0] cell_beat(input int port, input int cell_index,
                                                     input int beat);
    logic [95:0] header;
    logic [BeatWidth-1:0] data;
    data = {8{port[7:0], cell_index[7:0], beat[7:0], 8'hA5}};
    if (beat == 0) begin
      header = '0;
      header[2:1] = cell_class(port, cell_index);
      header[15:8] = TargetPort[7:0];
      header[23:16] = port[7:0];
      header[31:24] = cell_index[7:0];
      data[127:0] = {header_crc(header), header};
    end
    return data;
  endfunction

  function automatic logic [1:0] cell_class(input int port, input int cell_index);
    return 2'((port + cell_index) % NumClasses);
  endfunction

  // Inputs change a quarter cycle after the rising edge, and outputs are
  // sampled a quarter cycle before the next one
  task automatic next_cycle();
    @(posedge clk_i);
    #(ClockPeriod / 4);
  endtask

  task automatic sample();
    #(ClockPeriod / 2);
  endtask

  // Write a register over APB, one setup and one access cycle, checking the
  // controls in both and the completion in the access phase
  task automatic apb_write(input logic [11:0] address, input logic [31:0] data, inout int cycle);
    next_cycle();
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = 1'b1;
    paddr_i = address;
    pwdata_i = data;
    pstrb_i = 4'hF;
    sample();
    check_traffic(cycle++);
    next_cycle();
    penable_i = 1'b1;
    sample();
    check_traffic(cycle);
    check("write", cycle, "pready_o", pready_o, 1, 1'b1, 1'b0);
    check("write", cycle, "pslverr_o", pslverr_o, 1, 1'b0, 1'b0);
    cycle++;
    next_cycle();
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    sample();
    check_traffic(cycle++);
  endtask

  // Send CellsPerInput cells from every input to TargetPort and wait until all
  // have left, counting the cells of each class at every output
  task automatic run_traffic(inout int cycle);
    int sent[NumPorts];
    int beat[NumPorts];
    int out_beat[NumPorts];
    int received[NumClasses];
    int expected[NumClasses];
    int total_sent;
    int total_received;
    int first_cycle;
    logic [BeatWidth-1:0] out_data;

    total_sent = NumPorts * CellsPerInput;
    total_received = 0;
    for (int cls = 0; cls < NumClasses; cls++) begin
      received[cls] = 0;
      expected[cls] = 0;
    end
    for (int port = 0; port < NumPorts; port++) begin
      sent[port] = 0;
      beat[port] = 0;
      out_beat[port] = 0;
      for (int cell_index = 0; cell_index < CellsPerInput; cell_index++) begin
        expected[cell_class(port, cell_index)]++;
      end
    end

    first_cycle = cycle;
    while ((total_received < total_sent) && (cycle < first_cycle + TrafficCycles)) begin
      next_cycle();
      for (int port = 0; port < NumPorts; port++) begin
        s_axis_tvalid_i[port] = sent[port] < CellsPerInput;
        s_axis_tdata_i[port*BeatWidth+:BeatWidth] = cell_beat(port, sent[port], beat[port]);
        s_axis_tlast_i[port] = beat[port] == BeatsPerCell - 1;
      end
      sample();
      check_traffic(cycle);

      // Move on where a beat goes in at the coming edge
      for (int port = 0; port < NumPorts; port++) begin
        if (s_axis_tvalid_i[port] && (s_axis_tready_o[port] === 1'b1)) begin
          if (beat[port] == BeatsPerCell - 1) begin
            beat[port] = 0;
            sent[port]++;
          end else begin
            beat[port]++;
          end
        end
      end

      // Count the cells that leave, by the class in their header
      for (int port = 0; port < NumPorts; port++) begin
        if (m_axis_tvalid_o[port] === 1'b1) begin
          out_data = m_axis_tdata_o[port*BeatWidth+:BeatWidth];
          if ((out_beat[port] == 0) && (port == TargetPort)) begin
            received[out_data[2:1]]++;
            total_received++;
          end else if (out_beat[port] == 0) begin
            fail("traffic", cycle, $sformatf("cell at output %0d, sent to %0d", port, TargetPort));
          end
          out_beat[port] = (m_axis_tlast_o[port] === 1'b1) ? 0 : out_beat[port] + 1;
        end
      end
      cycle++;
    end

    next_cycle();
    s_axis_tvalid_i = '0;
    s_axis_tlast_i = '0;
    $display("gls-reset: %0d of %0d cells delivered by cycle %0d", total_received, total_sent,
             cycle);
    for (int cls = 0; cls < NumClasses; cls++) begin
      if (received[cls] != expected[cls]) begin
        fail("traffic", cycle, $sformatf("%0d cells of class %0d left output %0d, expected %0d",
                                         received[cls], cls, TargetPort, expected[cls]));
      end
    end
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

    // Put classes 0 to 2 into the deficit round robin group, commit, and wait
    // for the commit to reach the active set at a slot boundary
    $display("gls-reset: EGRESS_MODE 0x%h, QUANTUM 0x%h, %0d cells from each input to output %0d",
             EgressModeValue, QuantumValue, CellsPerInput, TargetPort);
    traffic_cycle = PostCycles + 1;
    apb_write(EgressModeAddress, EgressModeValue, traffic_cycle);
    apb_write(QuantumAddress, QuantumValue, traffic_cycle);
    apb_write(CtrlAddress, 32'h1, traffic_cycle);
    repeat (CommitCycles) begin
      next_cycle();
      sample();
      check_traffic(traffic_cycle++);
    end
    run_traffic(traffic_cycle);

    if (errors == 0) begin
      $display("gls-reset: PASS, every control output known and at its specified value, %s",
               "every cell delivered");
      $finish;
    end
    $display("gls-reset: FAILED with %0d errors", errors);
    $fatal(1);
  end

endmodule
