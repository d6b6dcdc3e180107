// Control and statistics blocks under test

module emb_stats_tb_top
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter bit STATS_EN = 1'b1,
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned REPORT_W = $bits(ecc_report_t),
    localparam int unsigned FLUSH_COUNT_W = NUM_CLASSES * OCC_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Events as flat fields, three bits per port for kinds and two for classes
    input logic [  NUM_PORTS-1:0] drop_valid_i,
    input logic [3*NUM_PORTS-1:0] drop_kind_i,
    input logic [2*NUM_PORTS-1:0] drop_cls_i,
    input logic [  NUM_PORTS-1:0] enq_valid_i,
    input logic [2*NUM_PORTS-1:0] enq_cls_i,
    input logic [  NUM_PORTS-1:0] credit_valid_i,
    input logic [2*NUM_PORTS-1:0] credit_cls_i,

    // Error path events: flush counts, poison drops per bank, the four reports of each port in
    // the order input data, input queue, output data, output queue, flush starts, and the
    // starts and counts of output flushes
    input  logic [              NUM_PORTS-1:0] flush_valid_i,
    input  logic [NUM_PORTS*FLUSH_COUNT_W-1:0] flush_count_i,
    input  logic [            2*NUM_PORTS-1:0] poison_valid_i,
    input  logic [            4*NUM_PORTS-1:0] poison_cls_i,
    input  logic [   4*NUM_PORTS*REPORT_W-1:0] report_i,
    input  logic [              NUM_PORTS-1:0] flush_start_i,
    input  logic [           32*NUM_PORTS-1:0] drop_flush_count_i,
    input  logic [              NUM_PORTS-1:0] out_flush_start_i,
    input  logic [              NUM_PORTS-1:0] output_flush_valid_i,
    input  logic [NUM_PORTS*FLUSH_COUNT_W-1:0] out_flush_count_i,
    output logic                               irq_o,
    output logic                               irq_fatal_o,

    // APB4
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // Active configuration, flattened
    output logic [$bits(cfg_t)-1:0] cfg_o,

    // Counter reads straight at the statistics block, in place of the control block's
    input  logic                    direct_i,
    input  logic                    direct_req_i,
    input  logic [      PORT_W-1:0] direct_port_i,
    input  logic [STAT_INDEX_W-1:0] direct_index_i,
    input  logic                    direct_high_i,
    output logic [            31:0] direct_rdata_o,
    output logic                    direct_ack_o
);

  logic [PHASE_W-1:0] phase_q;
  logic [SLOT_W-1:0] slot_q;
  cfg_t cfg;
  drop_count_t [NUM_PORTS-1:0] drop_count;
  drop_event_t [NUM_PORTS-1:0] drop_event;
  enq_notice_t [NUM_PORTS-1:0] enq;
  credit_ret_t [NUM_PORTS-1:0] credit;
  flush_count_t [NUM_PORTS-1:0] flush_count;
  flush_count_t [NUM_PORTS-1:0] output_flush_count;
  credit_ret_t [NUM_PORTS-1:0][NUM_BANKS-1:0] poison;
  ecc_report_t [NUM_PORTS-1:0] in_data_report;
  ecc_report_t [NUM_PORTS-1:0] in_queue_report;
  ecc_report_t [NUM_PORTS-1:0] out_data_report;
  ecc_report_t [NUM_PORTS-1:0] out_queue_report;
  logic stats_req;
  logic [PORT_W-1:0] stats_port;
  logic [STAT_INDEX_W-1:0] stats_index;
  logic stats_high;
  logic [31:0] stats_rdata;
  logic stats_ack;

  // Slot timer as the top level keeps it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      slot_q  <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
      if (phase_q == PHASE_W'(SLOT_CYCLES - 1)) begin
        slot_q <= slot_q + 1'b1;
      end
    end
  end

  // Pack the events
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_pack
    assign drop_event[port] = '{
            valid: drop_valid_i[port],
            kind: drop_kind_e'(drop_kind_i[3*port+:3]),
            cls: drop_cls_i[2*port+:2]
        };
    assign enq[port] = '{
            valid: enq_valid_i[port],
            mcast: 1'b0,
            output_port: '0,
            cls: enq_cls_i[2*port+:2],
            bank: 1'b0
        };
    assign credit[port] = '{
            valid: credit_valid_i[port],
            bank: 1'b0,
            cls: credit_cls_i[2*port+:2]
        };
    assign drop_count[port] = '{flush: drop_flush_count_i[32*port+:32], default: '0};
    assign flush_count[port] = '{
            valid: flush_valid_i[port],
            count: flush_count_i[FLUSH_COUNT_W*port+:FLUSH_COUNT_W]
        };
    assign output_flush_count[port] = '{
            valid: output_flush_valid_i[port],
            count: out_flush_count_i[FLUSH_COUNT_W*port+:FLUSH_COUNT_W]
        };
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      assign poison[port][bank] = '{
              valid: poison_valid_i[2*port+bank],
              bank: 1'(bank),
              cls: poison_cls_i[4*port+2*bank+:2]
          };
    end
    assign in_data_report[port]   = report_i[REPORT_W*(4*port+0)+:REPORT_W];
    assign in_queue_report[port]  = report_i[REPORT_W*(4*port+1)+:REPORT_W];
    assign out_data_report[port]  = report_i[REPORT_W*(4*port+2)+:REPORT_W];
    assign out_queue_report[port] = report_i[REPORT_W*(4*port+3)+:REPORT_W];
  end

  emb_ctrl #(
      .NUM_PORTS(NUM_PORTS),
      .STATS_EN (STATS_EN),
      .ECC_EN   (ECC_EN)
  ) u_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ready_i           (rst_ni),
      .phase_i           (phase_q),
      .slot_i            (slot_q),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (3'b000),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .drop_count_i      (drop_count),
      .in_data_report_i  (in_data_report),
      .in_queue_report_i (in_queue_report),
      .out_data_report_i (out_data_report),
      .out_queue_report_i(out_queue_report),
      .flush_start_i     (flush_start_i),
      .out_flush_start_i (out_flush_start_i),
      .drop_event_i      (drop_event),
      .plane_fence_i     (2'b00),
      .fenced_beat_i     ('0),
      .stats_req_o       (stats_req),
      .stats_port_o      (stats_port),
      .stats_index_o     (stats_index),
      .stats_high_o      (stats_high),
      .stats_rdata_i     (stats_rdata),
      .stats_ack_i       (stats_ack && !direct_i),
      .cfg_o             (cfg),
      .port_disable_o    (),
      .port_discard_o    (),
      .in_drained_i      ('0),
      .out_drained_i     ('0),
      .drained_edge_i    ('0),
      .irq_o             (irq_o),
      .irq_fatal_o       (irq_fatal_o)
  );

  if (STATS_EN) begin : g_stats
    emb_stats #(
        .NUM_PORTS(NUM_PORTS)
    ) u_stats (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .drop_event_i      (drop_event),
        .enq_i             (enq),
        .flush_count_i     (flush_count),
        .in_data_report_i  (in_data_report),
        .in_queue_report_i (in_queue_report),
        .copy_drop_i       ('0),
        .transmit_i        (credit),
        .drop_credit_i     (poison),
        .out_flush_count_i (output_flush_count),
        .out_data_report_i (out_data_report),
        .out_queue_report_i(out_queue_report),
        .req_i             (direct_i ? direct_req_i : stats_req),
        .port_i            (direct_i ? direct_port_i : stats_port),
        .index_i           (direct_i ? direct_index_i : stats_index),
        .high_i            (direct_i ? direct_high_i : stats_high),
        .rdata_o           (stats_rdata),
        .ack_o             (stats_ack)
    );
  end else begin : g_no_stats
    assign stats_rdata = '0;
    assign stats_ack   = 1'b0;
  end

  assign cfg_o = cfg;
  assign direct_rdata_o = stats_rdata;
  assign direct_ack_o = stats_ack && direct_i;

endmodule
