// Statistics counters

`include "emb_assert.svh"

module emb_stats
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Events
    input drop_event_t [NUM_PORTS-1:0] drop_event_i,
    input enq_notice_t [NUM_PORTS-1:0] enq_i,
    input credit_ret_t [NUM_PORTS-1:0] credit_i,

    // Register access
    input  logic                    req_i,
    input  logic [      PORT_W-1:0] port_i,
    input  logic [STAT_INDEX_W-1:0] index_i,
    input  logic                    high_i,
    output logic [            31:0] rdata_o,
    output logic                    ack_o
);

  // Counter geometry
  localparam int unsigned STAT_W = 48;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned HIGH_W = STAT_W - DATA_W;

  // Stored counters of one port: kinds 0 to 3 by class, then CRC and framing
  localparam int unsigned KIND_ENQ = 0;
  localparam int unsigned KIND_ADMIT = 1;
  localparam int unsigned KIND_DEST = 2;
  localparam int unsigned KIND_TX = 3;
  localparam int unsigned KIND_W = STAT_INDEX_W - CLASS_W;
  localparam int unsigned STORED_KINDS = 4;
  localparam int unsigned STORED = STORED_KINDS * NUM_CLASSES + 2;
  localparam int unsigned STORED_W = $clog2(STORED);
  localparam logic [STORED_W-1:0] STORED_CRC = STORED_W'(STORED_KINDS * NUM_CLASSES);
  localparam logic [STORED_W-1:0] STORED_FRAMING = STORED_W'(STORED_KINDS * NUM_CLASSES + 1);
  localparam logic [STAT_INDEX_W-1:0] INDEX_CRC = 5'd24;
  localparam logic [STAT_INDEX_W-1:0] INDEX_FRAMING = 5'd25;

  // Banks of two ports, each visited twice in a five-cycle frame
  localparam int unsigned BANK_PORTS = 2;
  localparam int unsigned STAT_BANKS = (NUM_PORTS + BANK_PORTS - 1) / BANK_PORTS;
  localparam int unsigned STAT_PORTS = STAT_BANKS * BANK_PORTS;
  localparam int unsigned BANK_WORDS = BANK_PORTS * STORED;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned BANK_SEL_W = (STAT_BANKS > 1) ? $clog2(STAT_BANKS) : 1;
  localparam int unsigned FRAME_W = 3;
  localparam logic [FRAME_W-1:0] FRAME_LAST = 3'd4;
  localparam logic [FRAME_W-1:0] FRAME_REGISTER = 3'd4;

  // Framing drops wait at most 15 cycles for a free visit
  localparam int unsigned FRAMING_W = 5;

  typedef enum logic [1:0] {
    READ_COUNTER = 2'd0,
    READ_ZERO    = 2'd1,
    READ_HIGH    = 2'd2
  } read_mode_e;

  // Storage slot of a register index
  function automatic logic [STORED_W-1:0] stored_slot(logic [STAT_INDEX_W-1:0] index);
    if (index == INDEX_CRC) begin
      return STORED_CRC;
    end else if (index == INDEX_FRAMING) begin
      return STORED_FRAMING;
    end
    return STORED_W'(index);
  endfunction

  function automatic logic index_stored(logic [STAT_INDEX_W-1:0] index);
    return (32'(index[STAT_INDEX_W-1-:KIND_W]) < STORED_KINDS) || (index == INDEX_CRC)
        || (index == INDEX_FRAMING);
  endfunction

  function automatic logic [STORED_W-1:0] kind_slot(int unsigned kind, logic [CLASS_W-1:0] cls);
    return STORED_W'(kind * NUM_CLASSES) + STORED_W'(cls);
  endfunction

  // Events padded to whole banks
  drop_event_t [ STAT_PORTS-1:0]                drop_event;
  enq_notice_t [ STAT_PORTS-1:0]                enq;
  credit_ret_t [ STAT_PORTS-1:0]                credit;

  // Held events per port
  logic        [ STAT_PORTS-1:0]                cell_event;
  logic        [ STAT_PORTS-1:0][ STORED_W-1:0] cell_event_slot;
  logic        [ STAT_PORTS-1:0]                framing_event;
  logic        [ STAT_PORTS-1:0]                cell_valid_q;
  logic        [ STAT_PORTS-1:0][ STORED_W-1:0] cell_slot_q;
  logic        [ STAT_PORTS-1:0]                credit_valid_q;
  logic        [ STAT_PORTS-1:0][  CLASS_W-1:0] credit_cls_q;
  logic        [ STAT_PORTS-1:0][FRAMING_W-1:0] framing_q;
  logic        [ STAT_PORTS-1:0]                cell_take;
  logic        [ STAT_PORTS-1:0]                credit_take;
  logic        [ STAT_PORTS-1:0]                framing_take;

  // Frame position, shared by every bank
  logic        [    FRAME_W-1:0]                frame_q;
  logic                                         register_turn;

  // Register access
  logic                                         read_stored;
  logic                                         read_start;
  logic                                         read_busy_q;
  logic        [ BANK_SEL_W-1:0]                read_bank;
  logic        [BANK_ADDR_W-1:0]                read_addr;
  logic                                         read_valid_q;
  read_mode_e                                   read_mode_q;
  logic        [ BANK_SEL_W-1:0]                read_bank_q;
  logic        [     STAT_W-1:0]                read_value;
  logic        [     HIGH_W-1:0]                high_q;
  logic        [ STAT_BANKS-1:0][   STAT_W-1:0] bank_old;

  logic                                         unused_credit_bank;

  // Pad absent ports with idle inputs
  for (genvar port = 0; port < STAT_PORTS; port++) begin : g_pad
    if (port < NUM_PORTS) begin : g_present
      assign drop_event[port] = drop_event_i[port];
      assign enq[port] = enq_i[port];
      assign credit[port] = credit_i[port];
    end else begin : g_absent
      assign drop_event[port] = '0;
      assign enq[port] = '0;
      assign credit[port] = '0;
    end
  end

  // Advance the frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
    end else if (frame_q == FRAME_LAST) begin
      frame_q <= '0;
    end else begin
      frame_q <= frame_q + 1'b1;
    end
  end

  assign register_turn = (frame_q == FRAME_REGISTER);

  // Decode events
  for (genvar port = 0; port < STAT_PORTS; port++) begin : g_decode
    assign framing_event[port] = drop_event[port].valid && (drop_event[port].kind == DROP_FRAMING);
    assign cell_event[port] = enq[port].valid || (drop_event[port].valid && !framing_event[port]);

    always_comb begin
      cell_event_slot[port] = kind_slot(KIND_ENQ, enq[port].cls);
      if (!enq[port].valid) begin
        case (drop_event[port].kind)
          DROP_CRC: cell_event_slot[port] = STORED_CRC;
          DROP_DEST: cell_event_slot[port] = kind_slot(KIND_DEST, drop_event[port].cls);
          DROP_ADMIT: cell_event_slot[port] = kind_slot(KIND_ADMIT, drop_event[port].cls);
          default: cell_event_slot[port] = STORED_FRAMING;
        endcase
      end
    end
  end

  // Hold one cell event, one credit and a framing sum per port until its visit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_valid_q <= '0;
      cell_slot_q <= '0;
      credit_valid_q <= '0;
      credit_cls_q <= '0;
      framing_q <= '0;
    end else begin
      for (int unsigned port = 0; port < STAT_PORTS; port++) begin
        if (cell_event[port]) begin
          cell_valid_q[port] <= 1'b1;
          cell_slot_q[port]  <= cell_event_slot[port];
        end else if (cell_take[port]) begin
          cell_valid_q[port] <= 1'b0;
        end

        if (credit[port].valid) begin
          credit_valid_q[port] <= 1'b1;
          credit_cls_q[port]   <= credit[port].cls;
        end else if (credit_take[port]) begin
          credit_valid_q[port] <= 1'b0;
        end

        framing_q[port] <= (framing_take[port] ? '0 : framing_q[port])
            + FRAMING_W'(framing_event[port]);
      end
    end
  end

  // Start a register read: high words and reserved counters at once, counters in the register turn
  assign read_stored = index_stored(index_i);
  assign read_start  = req_i && !read_busy_q && (high_i || !read_stored || register_turn);
  assign read_bank   = BANK_SEL_W'(port_i[PORT_W-1:1]);
  assign read_addr   = {stored_slot(index_i), port_i[0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q  <= 1'b0;
      read_valid_q <= 1'b0;
      read_mode_q  <= READ_COUNTER;
      read_bank_q  <= '0;
    end else begin
      read_busy_q  <= req_i && (read_busy_q || read_start);
      read_valid_q <= read_start;
      if (read_start) begin
        read_bank_q <= read_bank;
        if (high_i) begin
          read_mode_q <= READ_HIGH;
        end else if (!read_stored) begin
          read_mode_q <= READ_ZERO;
        end else begin
          read_mode_q <= READ_COUNTER;
        end
      end
    end
  end

  // Counter banks
  for (genvar bank = 0; bank < STAT_BANKS; bank++) begin : g_bank
    localparam int unsigned FIRST = bank * BANK_PORTS;

    logic [ BANK_PORTS-1:0] bank_cell_take;
    logic [ BANK_PORTS-1:0] bank_credit_take;
    logic [ BANK_PORTS-1:0] bank_framing_take;
    logic                   op_valid;
    logic [BANK_ADDR_W-1:0] op_addr;
    logic [  FRAMING_W-1:0] op_amount;
    logic                   op_clear;
    logic [ BANK_WORDS-1:0] row_valid_q;

    logic                   stage_valid_q;
    logic [BANK_ADDR_W-1:0] stage_addr_q;
    logic [  FRAMING_W-1:0] stage_amount_q;
    logic                   stage_clear_q;
    logic                   stage_row_valid_q;

    logic                   bypass_valid_q;
    logic [BANK_ADDR_W-1:0] bypass_addr_q;
    logic [     STAT_W-1:0] bypass_data_q;

    logic [     STAT_W-1:0] ram_rdata;
    logic [     STAT_W-1:0] old_value;
    logic [     STAT_W-1:0] new_value;

    // Choose this cycle's operation from the frame position
    always_comb begin
      op_valid = 1'b0;
      op_addr = '0;
      op_amount = FRAMING_W'(1);
      op_clear = 1'b0;
      bank_cell_take = '0;
      bank_credit_take = '0;
      bank_framing_take = '0;

      if (register_turn) begin
        if (read_start && !high_i && read_stored && (read_bank == BANK_SEL_W'(bank))) begin
          op_valid = 1'b1;
          op_addr  = read_addr;
          op_clear = 1'b1;
        end
      end else begin
        for (int unsigned local_port = 0; local_port < BANK_PORTS; local_port++) begin
          if (32'(frame_q[0]) == local_port) begin
            // Ingress turn takes the cell event, egress turn the credit, either one a framing sum
            if (!frame_q[1] && cell_valid_q[FIRST+local_port]) begin
              op_valid = 1'b1;
              op_addr = {cell_slot_q[FIRST+local_port], 1'(local_port)};
              bank_cell_take[local_port] = 1'b1;
            end else if (frame_q[1] && credit_valid_q[FIRST+local_port]) begin
              op_valid = 1'b1;
              op_addr = {kind_slot(KIND_TX, credit_cls_q[FIRST+local_port]), 1'(local_port)};
              bank_credit_take[local_port] = 1'b1;
            end else if (framing_q[FIRST+local_port] != '0) begin
              op_valid = 1'b1;
              op_addr = {STORED_FRAMING, 1'(local_port)};
              op_amount = framing_q[FIRST+local_port];
              bank_framing_take[local_port] = 1'b1;
            end
          end
        end
      end
    end

    assign cell_take[FIRST+:BANK_PORTS] = bank_cell_take;
    assign credit_take[FIRST+:BANK_PORTS] = bank_credit_take;
    assign framing_take[FIRST+:BANK_PORTS] = bank_framing_take;

    // Read stage: rows never written are not read and count as zero
    emb_rf_1r1w #(
        .WORDS(BANK_WORDS),
        .WIDTH(STAT_W)
    ) u_counters (
        .clk_i  (clk_i),
        .we_i   (stage_valid_q),
        .waddr_i(stage_addr_q),
        .wdata_i(new_value),
        .re_i   (op_valid && row_valid_q[op_addr]),
        .raddr_i(op_addr),
        .rdata_o(ram_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_valid_q <= 1'b0;
        stage_addr_q <= '0;
        stage_amount_q <= '0;
        stage_clear_q <= 1'b0;
        stage_row_valid_q <= 1'b0;
      end else begin
        stage_valid_q <= op_valid;
        if (op_valid) begin
          stage_addr_q <= op_addr;
          stage_amount_q <= op_amount;
          stage_clear_q <= op_clear;
          stage_row_valid_q <= row_valid_q[op_addr];
        end
      end
    end

    // Update stage: the write of the cycle before is not yet in the read data, so bypass it
    assign old_value = (bypass_valid_q && (bypass_addr_q == stage_addr_q)) ? bypass_data_q
        : (stage_row_valid_q ? ram_rdata : '0);
    assign new_value = stage_clear_q ? '0 : old_value + STAT_W'(stage_amount_q);
    assign bank_old[bank] = old_value;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bypass_valid_q <= 1'b0;
        bypass_addr_q <= '0;
        bypass_data_q <= '0;
        row_valid_q <= '0;
      end else begin
        bypass_valid_q <= stage_valid_q;
        if (stage_valid_q) begin
          bypass_addr_q <= stage_addr_q;
          bypass_data_q <= new_value;
          row_valid_q[stage_addr_q] <= 1'b1;
        end
      end
    end

    // One operation per cycle, always on a row of this bank
    `EMB_ASSERT(a_op_in_range, op_valid |-> 32'(op_addr) < BANK_WORDS)
    `EMB_ASSERT(a_one_take, $onehot0({bank_cell_take, bank_credit_take, bank_framing_take}))
  end

  // Answer the read in the update stage and keep the high half
  always_comb begin
    read_value = '0;
    if (read_mode_q == READ_COUNTER) begin
      read_value = bank_old[read_bank_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_q <= '0;
    end else if (read_valid_q && (read_mode_q != READ_HIGH)) begin
      high_q <= read_value[STAT_W-1-:HIGH_W];
    end
  end

  assign ack_o   = read_valid_q;
  assign rdata_o = (read_mode_q == READ_HIGH) ? DATA_W'(high_q) : read_value[DATA_W-1:0];

  always_comb begin
    unused_credit_bank = 1'b0;
    for (int unsigned port = 0; port < STAT_PORTS; port++) begin
      unused_credit_bank ^= credit[port].bank;
    end
  end

  // No held event is ever overwritten
  for (genvar port = 0; port < STAT_PORTS; port++) begin : g_event_checks
    `EMB_ASSERT(a_cell_kept, cell_event[port] |-> !cell_valid_q[port] || cell_take[port])
    `EMB_ASSERT(a_credit_kept, credit[port].valid |-> !credit_valid_q[port] || credit_take[port])
    `EMB_ASSERT(a_framing_kept, framing_event[port] && !framing_take[port] |-> !(&framing_q[port]))
    `EMB_ASSERT(a_one_cell_event,
                !(enq[port].valid && drop_event[port].valid && !framing_event[port]))
  end

  // Register handshake
  `EMB_ASSERT(a_port_present, req_i |-> 32'(port_i) < NUM_PORTS)
  `EMB_ASSERT(a_request_held, req_i && !ack_o |=> req_i)
  `EMB_ASSERT(a_request_stable, req_i && $past(req_i) |-> $stable(port_i) && $stable(index_i)
                                && $stable(high_i))
  `EMB_ASSERT(a_ack_on_request, ack_o |-> req_i)
  `EMB_ASSERT(a_request_drops, ack_o |=> !req_i)

endmodule
