// Statistics counters

`include "emb_assert.svh"

module emb_stats
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Input events
    input drop_event_t  [NUM_PORTS-1:0] drop_event_i,
    input enq_notice_t  [NUM_PORTS-1:0] enq_i,
    input flush_count_t [NUM_PORTS-1:0] flush_count_i,
    input ecc_report_t  [NUM_PORTS-1:0] in_data_report_i,
    input ecc_report_t  [NUM_PORTS-1:0] in_queue_report_i,
    input copy_drop_t   [NUM_PORTS-1:0] copy_drop_i,

    // Output events
    input credit_ret_t  [NUM_PORTS-1:0]                transmit_i,
    input credit_ret_t  [NUM_PORTS-1:0][NUM_BANKS-1:0] drop_credit_i,
    input flush_count_t [NUM_PORTS-1:0]                out_flush_count_i,
    input ecc_report_t  [NUM_PORTS-1:0]                out_data_report_i,
    input ecc_report_t  [NUM_PORTS-1:0]                out_queue_report_i,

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

  // Every port has an input lane and an output lane, each with its own register file
  localparam int unsigned LANES = 2;
  localparam int unsigned LANE_IN = 0;
  localparam int unsigned LANE_OUT = 1;
  localparam int unsigned LANE_ROWS_MAX = 25;
  localparam int unsigned LANE_ADDR_W = $clog2(LANE_ROWS_MAX);

  // Register indices
  localparam logic [STAT_INDEX_W-1:0] INDEX_TX = 6'd12;
  localparam logic [STAT_INDEX_W-1:0] INDEX_FLUSH = 6'd16;
  localparam logic [STAT_INDEX_W-1:0] INDEX_POISON = 6'd20;
  localparam logic [STAT_INDEX_W-1:0] INDEX_CRC = 6'd24;
  localparam logic [STAT_INDEX_W-1:0] INDEX_FRAMING = 6'd25;
  localparam logic [STAT_INDEX_W-1:0] INDEX_IN_ERROR = 6'd26;
  localparam logic [STAT_INDEX_W-1:0] INDEX_OUT_ERROR = 6'd29;
  localparam logic [STAT_INDEX_W-1:0] INDEX_COPY = 6'd32;

  // Input lane rows: enqueued, admission and destination by class, flush by class, CRC,
  // framing, the three input error counters, then disabled-output copy drops by class
  localparam int unsigned IN_ROWS = 25;
  localparam logic [LANE_ADDR_W-1:0] ROW_ENQ = 5'd0;
  localparam logic [LANE_ADDR_W-1:0] ROW_ADMIT = 5'd4;
  localparam logic [LANE_ADDR_W-1:0] ROW_DEST = 5'd8;
  localparam logic [LANE_ADDR_W-1:0] ROW_FLUSH = 5'd12;
  localparam logic [LANE_ADDR_W-1:0] ROW_CRC = 5'd16;
  localparam logic [LANE_ADDR_W-1:0] ROW_FRAMING = 5'd17;
  localparam logic [LANE_ADDR_W-1:0] ROW_IN_ERROR = 5'd18;
  localparam logic [LANE_ADDR_W-1:0] ROW_COPY = 5'd21;

  // Output lane rows: transmitted and output drops by class, then the output error counters
  localparam int unsigned OUT_ROWS = 11;
  localparam logic [LANE_ADDR_W-1:0] ROW_TX = 5'd0;
  localparam logic [LANE_ADDR_W-1:0] ROW_POISON = 5'd4;
  localparam logic [LANE_ADDR_W-1:0] ROW_OUT_ERROR = 5'd8;

  // Frame of 16 cycles. In every four cycles the first takes a held event, the next two take
  // accumulators and the last a register read, so each accumulator is emptied once per frame.
  localparam int unsigned FRAME_W = 4;
  localparam int unsigned TURN_W = 2;
  localparam logic [TURN_W-1:0] TURN_EVENT = 2'd0;
  localparam logic [TURN_W-1:0] TURN_REGISTER = 2'd3;
  localparam int unsigned ACCS = 8;
  localparam int unsigned ACC_INDEX_W = $clog2(ACCS);
  localparam int unsigned ERROR_COUNTERS = 3;

  // Accumulators of the input lane and the output lane
  localparam int unsigned ACC_FLUSH = 0;
  localparam int unsigned ACC_FRAMING = 4;
  localparam int unsigned ACC_IN_ERROR = 5;
  localparam int unsigned ACC_OUT_DROP = 0;
  localparam int unsigned ACC_OUT_ERROR = 4;

  // Each accumulator holds the most that one frame can bring. That is two flushes of a whole
  // buffer plus flush drops at check, a framing drop per cycle, one flush of a whole egress
  // buffer or two poison drops per cycle, or two full error reports per cycle. No poison
  // drop falls in the frame of an output flush count.
  localparam int unsigned FLUSH_ACC_W = OCC_W + 1;
  localparam int unsigned FRAMING_W = 5;
  localparam int unsigned OUT_DROP_W = 8;
  localparam int unsigned ERROR_W = ECC_COUNT_W + 1 + FRAME_W;
  localparam int unsigned AMOUNT_W = FLUSH_ACC_W;

  typedef enum logic {
    READ_COUNTER = 1'b0,
    READ_HIGH    = 1'b1
  } read_mode_e;

  // Lane and row of a register index
  function automatic logic index_lane(logic [STAT_INDEX_W-1:0] index);
    return ((index >= INDEX_TX) && (index < INDEX_FLUSH))
        || ((index >= INDEX_POISON) && (index < INDEX_CRC))
        || ((index >= INDEX_OUT_ERROR) && (index < INDEX_COPY));
  endfunction

  function automatic logic [LANE_ADDR_W-1:0] index_row(logic [STAT_INDEX_W-1:0] index);
    if (index < INDEX_TX) begin
      return LANE_ADDR_W'(index);
    end else if (index < INDEX_FLUSH) begin
      return ROW_TX + LANE_ADDR_W'(index - INDEX_TX);
    end else if (index < INDEX_POISON) begin
      return ROW_FLUSH + LANE_ADDR_W'(index - INDEX_FLUSH);
    end else if (index < INDEX_CRC) begin
      return ROW_POISON + LANE_ADDR_W'(index - INDEX_POISON);
    end else if (index == INDEX_CRC) begin
      return ROW_CRC;
    end else if (index == INDEX_FRAMING) begin
      return ROW_FRAMING;
    end else if (index < INDEX_OUT_ERROR) begin
      return ROW_IN_ERROR + LANE_ADDR_W'(index - INDEX_IN_ERROR);
    end else if (index < INDEX_COPY) begin
      return ROW_OUT_ERROR + LANE_ADDR_W'(index - INDEX_OUT_ERROR);
    end
    return ROW_COPY + LANE_ADDR_W'(index - INDEX_COPY);
  endfunction

  // Row and width of an accumulator, zero width for the unused turn of the output lane
  function automatic logic [LANE_ADDR_W-1:0] acc_row(logic lane, logic [ACC_INDEX_W-1:0] acc);
    if (lane == 1'(LANE_IN)) begin
      if (32'(acc) < ACC_FRAMING) begin
        return ROW_FLUSH + LANE_ADDR_W'(acc);
      end else if (32'(acc) == ACC_FRAMING) begin
        return ROW_FRAMING;
      end
      return ROW_IN_ERROR + LANE_ADDR_W'(32'(acc) - ACC_IN_ERROR);
    end else if (32'(acc) < ACC_OUT_ERROR) begin
      return ROW_POISON + LANE_ADDR_W'(acc);
    end
    return ROW_OUT_ERROR + LANE_ADDR_W'(32'(acc) - ACC_OUT_ERROR);
  endfunction

  function automatic int unsigned acc_width(int unsigned lane, int unsigned acc);
    if (lane == LANE_IN) begin
      if (acc < ACC_FRAMING) begin
        return FLUSH_ACC_W;
      end else if (acc == ACC_FRAMING) begin
        return FRAMING_W;
      end
      return ERROR_W;
    end else if (acc < ACC_OUT_ERROR) begin
      return OUT_DROP_W;
    end else if (acc < ACC_OUT_ERROR + ERROR_COUNTERS) begin
      return ERROR_W;
    end
    return 0;
  endfunction

  // Frame position, shared by every port
  logic       [    FRAME_W-1:0]                             frame_q;
  logic       [     TURN_W-1:0]                             turn;
  logic                                                     event_turn;
  logic                                                     acc_turn;
  logic                                                     register_turn;
  logic       [ACC_INDEX_W-1:0]                             acc_index;

  // Lane operations
  logic       [  NUM_PORTS-1:0][LANES-1:0]                  lane_op_valid;
  logic       [  NUM_PORTS-1:0][LANES-1:0][LANE_ADDR_W-1:0] lane_op_row;
  logic       [  NUM_PORTS-1:0][LANES-1:0][   AMOUNT_W-1:0] lane_op_amount;
  logic       [  NUM_PORTS-1:0][LANES-1:0]                  lane_op_clear;
  logic       [  NUM_PORTS-1:0][LANES-1:0][     STAT_W-1:0] lane_old;

  // Register access
  logic                                                     read_start;
  logic                                                     read_busy_q;
  logic                                                     read_lane;
  logic       [LANE_ADDR_W-1:0]                             read_row;
  logic                                                     read_valid_q;
  logic                                                     read_done_q;
  read_mode_e                                               read_mode_q;
  logic       [     PORT_W-1:0]                             read_port_q;
  logic                                                     read_lane_q;
  logic       [     DATA_W-1:0]                             read_value_q;
  logic       [     HIGH_W-1:0]                             high_q;
  logic       [  NUM_PORTS-1:0]                             unused_bits;

  // Advance the frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
    end else begin
      frame_q <= frame_q + 1'b1;
    end
  end

  assign turn = frame_q[TURN_W-1:0];
  assign event_turn = (turn == TURN_EVENT);
  assign register_turn = (turn == TURN_REGISTER);
  assign acc_turn = !event_turn && !register_turn;
  assign acc_index = {frame_q[FRAME_W-1:TURN_W], turn[1]};

  // Start a register read: high words at once, counters in the register turn
  assign read_start = req_i && !read_busy_q && (high_i || register_turn);
  assign read_lane = index_lane(index_i);
  assign read_row = index_row(index_i);

  // Answer the read two cycles after its turn and keep the high half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q  <= 1'b0;
      read_valid_q <= 1'b0;
      read_done_q  <= 1'b0;
      read_mode_q  <= READ_COUNTER;
      read_port_q  <= '0;
      read_lane_q  <= 1'b0;
      read_value_q <= '0;
      high_q       <= '0;
    end else begin
      read_busy_q  <= req_i && (read_busy_q || read_start);
      read_valid_q <= read_start;
      read_done_q  <= read_valid_q;
      if (read_start) begin
        read_mode_q <= high_i ? READ_HIGH : READ_COUNTER;
        read_port_q <= port_i;
        read_lane_q <= read_lane;
      end
      if (read_valid_q && (read_mode_q == READ_COUNTER)) begin
        read_value_q <= lane_old[read_port_q][read_lane_q][DATA_W-1:0];
        high_q <= lane_old[read_port_q][read_lane_q][STAT_W-1-:HIGH_W];
      end
    end
  end

  assign ack_o   = read_done_q;
  assign rdata_o = (read_mode_q == READ_HIGH) ? DATA_W'(high_q) : read_value_q;

  // Counter lanes of every port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_file
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      localparam int unsigned ROWS = (lane == LANE_IN) ? IN_ROWS : OUT_ROWS;
      localparam int unsigned ADDR_W = $clog2(ROWS);

      logic [    ROWS-1:0] row_valid_q;
      logic                stage_valid_q;
      logic [  ADDR_W-1:0] stage_row_q;
      logic [AMOUNT_W-1:0] stage_amount_q;
      logic                stage_clear_q;
      logic                stage_row_valid_q;
      logic                bypass_valid_q;
      logic [  ADDR_W-1:0] bypass_row_q;
      logic [  STAT_W-1:0] bypass_data_q;
      logic [  STAT_W-1:0] ram_rdata;
      logic [  STAT_W-1:0] old_value;
      logic [  STAT_W-1:0] new_value;
      logic                op_valid;
      logic [  ADDR_W-1:0] row;
      logic [AMOUNT_W-1:0] op_amount;
      logic                op_clear;

      assign op_valid = lane_op_valid[port][lane];
      assign row = lane_op_row[port][lane][ADDR_W-1:0];
      assign op_amount = lane_op_amount[port][lane];
      assign op_clear = lane_op_clear[port][lane];

      // Read stage: rows never written are not read and count as zero
      emb_rf_1r1w #(
          .WORDS(ROWS),
          .WIDTH(STAT_W)
      ) u_counters (
          .clk_i  (clk_i),
          .we_i   (stage_valid_q),
          .waddr_i(stage_row_q),
          .wdata_i(new_value),
          .re_i   (op_valid && row_valid_q[row]),
          .raddr_i(row),
          .rdata_o(ram_rdata)
      );

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          stage_valid_q <= 1'b0;
          stage_row_q <= '0;
          stage_amount_q <= '0;
          stage_clear_q <= 1'b0;
          stage_row_valid_q <= 1'b0;
        end else begin
          stage_valid_q <= op_valid;
          if (op_valid) begin
            stage_row_q <= row;
            stage_amount_q <= op_amount;
            stage_clear_q <= op_clear;
            stage_row_valid_q <= row_valid_q[row];
          end
        end
      end

      // Update stage: the write of the cycle before is not yet in the read data, so bypass it
      assign old_value = (bypass_valid_q && (bypass_row_q == stage_row_q)) ? bypass_data_q
          : (stage_row_valid_q ? ram_rdata : '0);
      assign new_value = stage_clear_q ? '0 : old_value + STAT_W'(stage_amount_q);
      assign lane_old[port][lane] = old_value;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          bypass_valid_q <= 1'b0;
          bypass_row_q <= '0;
          bypass_data_q <= '0;
          row_valid_q <= '0;
        end else begin
          bypass_valid_q <= stage_valid_q;
          if (stage_valid_q) begin
            bypass_row_q <= stage_row_q;
            bypass_data_q <= new_value;
            row_valid_q[stage_row_q] <= 1'b1;
          end
        end
      end

      `EMB_ASSERT(a_row_in_range, lane_op_valid[port][lane] |-> 32'(lane_op_row[port][lane]) < ROWS)
      `EMB_ASSERT(a_row_bits, lane_op_row[port][lane] == LANE_ADDR_W'(row))
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic                                                     framing_event;
    logic                                                     flush_event;
    logic                                                     cell_event;
    logic [         LANES-1:0]                                event_valid;
    logic [         LANES-1:0][LANE_ADDR_W-1:0]               event_row;
    logic [         LANES-1:0]                                held_valid_q;
    logic [         LANES-1:0][LANE_ADDR_W-1:0]               held_row_q;
    logic [         LANES-1:0]                                held_take;
    logic [ERROR_COUNTERS-1:0][      LANES-1:0][ ERROR_W-1:0] error_add;
    logic [         LANES-1:0][       ACCS-1:0][AMOUNT_W-1:0] acc_add;
    logic [         LANES-1:0][       ACCS-1:0][AMOUNT_W-1:0] acc_amount;
    logic [         LANES-1:0][       ACCS-1:0]               acc_take;
    logic                                                     read_here;

    // Decode the events held for the event turn
    assign framing_event = drop_event_i[port].valid && (drop_event_i[port].kind == DROP_FRAMING);
    assign flush_event = drop_event_i[port].valid && (drop_event_i[port].kind == DROP_FLUSH);
    assign cell_event = enq_i[port].valid
        || (drop_event_i[port].valid && !framing_event && !flush_event);

    assign event_valid[LANE_IN] = cell_event;
    assign event_valid[LANE_OUT] = transmit_i[port].valid;
    assign event_row[LANE_OUT] = ROW_TX + LANE_ADDR_W'(transmit_i[port].cls);

    always_comb begin
      event_row[LANE_IN] = ROW_ENQ + LANE_ADDR_W'(enq_i[port].cls);
      if (!enq_i[port].valid) begin
        case (drop_event_i[port].kind)
          DROP_CRC:  event_row[LANE_IN] = ROW_CRC;
          DROP_DEST: event_row[LANE_IN] = ROW_DEST + LANE_ADDR_W'(drop_event_i[port].cls);
          default:   event_row[LANE_IN] = ROW_ADMIT + LANE_ADDR_W'(drop_event_i[port].cls);
        endcase
      end
    end

    // Collect this cycle's increments of the summed counters
    assign error_add[0][LANE_IN] = ERROR_W'(in_data_report_i[port].corrected)
        + ERROR_W'(in_queue_report_i[port].corrected);
    assign error_add[1][LANE_IN] = ERROR_W'(in_data_report_i[port].uncorrectable);
    assign error_add[2][LANE_IN] = ERROR_W'(in_queue_report_i[port].uncorrectable);
    assign error_add[0][LANE_OUT] = ERROR_W'(out_data_report_i[port].corrected)
        + ERROR_W'(out_queue_report_i[port].corrected);
    assign error_add[1][LANE_OUT] = ERROR_W'(out_data_report_i[port].uncorrectable);
    assign error_add[2][LANE_OUT] = ERROR_W'(out_queue_report_i[port].uncorrectable);

    always_comb begin
      acc_add = '0;
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        acc_add[LANE_IN][ACC_FLUSH+cls] =
            (flush_count_i[port].valid ? AMOUNT_W'(flush_count_i[port].count[cls]) : '0)
            + AMOUNT_W'(flush_event && (32'(drop_event_i[port].cls) == cls));
        acc_add[LANE_OUT][ACC_OUT_DROP+cls] = out_flush_count_i[port].valid
            ? AMOUNT_W'(out_flush_count_i[port].count[cls]) : '0;
        for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
          acc_add[LANE_OUT][ACC_OUT_DROP+cls] += AMOUNT_W'(drop_credit_i[port][bank].valid
              && (32'(drop_credit_i[port][bank].cls) == cls));
        end
      end
      acc_add[LANE_IN][ACC_FRAMING] = AMOUNT_W'(framing_event);
      for (int unsigned counter = 0; counter < ERROR_COUNTERS; counter++) begin
        acc_add[LANE_IN][ACC_IN_ERROR+counter]   = AMOUNT_W'(error_add[counter][LANE_IN]);
        acc_add[LANE_OUT][ACC_OUT_ERROR+counter] = AMOUNT_W'(error_add[counter][LANE_OUT]);
      end
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      // Hold one event until its turn
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          held_valid_q[lane] <= 1'b0;
          held_row_q[lane]   <= '0;
        end else if (event_valid[lane]) begin
          held_valid_q[lane] <= 1'b1;
          held_row_q[lane]   <= event_row[lane];
        end else if (held_take[lane]) begin
          held_valid_q[lane] <= 1'b0;
        end
      end

      // Add the increments to each accumulator, emptied when its turn takes it
      for (genvar acc = 0; acc < ACCS; acc++) begin : g_acc
        localparam int unsigned WIDTH = acc_width(lane, acc);

        if (WIDTH == 0) begin : g_unused
          assign acc_amount[lane][acc] = '0;
        end else begin : g_sum
          logic [  WIDTH:0] sum;
          logic [WIDTH-1:0] acc_q;

          assign sum = (acc_take[lane][acc] ? '0 : (WIDTH + 1)'(acc_q))
              + (WIDTH + 1)'(acc_add[lane][acc]);

          always_ff @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              acc_q <= '0;
            end else begin
              acc_q <= sum[WIDTH-1:0];
            end
          end

          assign acc_amount[lane][acc] = AMOUNT_W'(acc_q);

          `EMB_ASSERT(a_add_fits, 32'(acc_add[lane][acc]) < (32'd1 << WIDTH))
          `EMB_ASSERT(a_sum_fits, !sum[WIDTH])
        end
      end

      `EMB_ASSERT(a_held_kept, event_valid[lane] |-> !held_valid_q[lane] || held_take[lane])
      `EMB_ASSERT(a_take_in_turn, acc_take[lane] == '0 || acc_turn)
      `EMB_ASSERT(a_take_one, $onehot0(acc_take[lane]))
    end

    // Hold the copy drops of one cell until an input event turn with no cell event
    logic                   copy_valid_q;
    logic [LANE_ADDR_W-1:0] copy_row_q;
    logic [     PORT_W-1:0] copy_count_q;
    logic                   copy_take;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_valid_q <= 1'b0;
        copy_row_q   <= '0;
        copy_count_q <= '0;
      end else if (copy_drop_i[port].valid) begin
        copy_valid_q <= 1'b1;
        copy_row_q   <= ROW_COPY + LANE_ADDR_W'(copy_drop_i[port].cls);
        copy_count_q <= copy_drop_i[port].count;
      end else if (copy_take) begin
        copy_valid_q <= 1'b0;
      end
    end

    assign read_here = read_start && !high_i && (port_i == PORT_W'(port));

    // Choose each lane's operation from the frame position
    always_comb begin
      lane_op_valid[port] = '0;
      lane_op_row[port] = '0;
      lane_op_amount[port] = '0;
      lane_op_clear[port] = '0;
      held_take = '0;
      copy_take = 1'b0;
      acc_take = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (register_turn) begin
          if (read_here && (read_lane == 1'(lane))) begin
            lane_op_valid[port][lane] = 1'b1;
            lane_op_row[port][lane]   = read_row;
            lane_op_clear[port][lane] = 1'b1;
          end
        end else if (event_turn) begin
          if (held_valid_q[lane]) begin
            lane_op_valid[port][lane] = 1'b1;
            lane_op_row[port][lane] = held_row_q[lane];
            lane_op_amount[port][lane] = AMOUNT_W'(1);
            held_take[lane] = 1'b1;
          end else if ((lane == LANE_IN) && copy_valid_q) begin
            lane_op_valid[port][lane] = 1'b1;
            lane_op_row[port][lane] = copy_row_q;
            lane_op_amount[port][lane] = AMOUNT_W'(copy_count_q);
            copy_take = 1'b1;
          end
        end else if (acc_amount[lane][acc_index] != '0) begin
          lane_op_valid[port][lane] = 1'b1;
          lane_op_row[port][lane] = acc_row(1'(lane), acc_index);
          lane_op_amount[port][lane] = acc_amount[lane][acc_index];
          acc_take[lane][acc_index] = 1'b1;
        end
      end
    end

    assign unused_bits[port] = ^{enq_i[port].mcast, enq_i[port].output_port, enq_i[port].bank,
                                 transmit_i[port].bank, drop_credit_i[port], in_data_report_i[port],
                                 in_queue_report_i[port], out_data_report_i[port],
                                 out_queue_report_i[port]};

    `EMB_ASSERT(a_one_cell_event,
                !(enq_i[port].valid && drop_event_i[port].valid && !framing_event && !flush_event))

`ifndef SYNTHESIS
    // A copy drop waits behind at most one cell event, so it is taken within 8 cycles
    logic [FRAME_W-1:0] copy_wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_wait_q <= '0;
      end else if (copy_drop_i[port].valid) begin
        copy_wait_q <= '0;
      end else if (copy_valid_q && !copy_take) begin
        copy_wait_q <= copy_wait_q + 1'b1;
      end
    end

    `EMB_ASSERT(a_copy_kept, copy_drop_i[port].valid |-> !copy_valid_q || copy_take)
    `EMB_ASSERT(a_copy_wait, copy_valid_q |-> copy_wait_q < FRAME_W'(8))
    `EMB_ASSERT(a_copy_count, copy_drop_i[port].valid |-> copy_drop_i[port].count != '0)
`endif
  end

  // Register handshake
  `EMB_ASSERT(a_port_present, req_i |-> 32'(port_i) < NUM_PORTS)
  `EMB_ASSERT(a_index_present, req_i |-> index_i < INDEX_COPY + STAT_INDEX_W'(NUM_CLASSES))
  `EMB_ASSERT(a_request_held, req_i && !ack_o |=> req_i)
  `EMB_ASSERT(a_request_stable, req_i && $past(req_i) |-> $stable(port_i) && $stable(index_i)
                                && $stable(high_i))
  `EMB_ASSERT(a_ack_on_request, ack_o |-> req_i)
  `EMB_ASSERT(a_request_drops, ack_o |=> !req_i)

endmodule
