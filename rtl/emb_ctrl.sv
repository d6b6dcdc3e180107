// Control registers

`include "emb_assert.svh"

module emb_ctrl
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned VOQ_CELLS = 1024,
    parameter bit MCAST_EN = 1'b1,
    parameter bit STATS_EN = 1'b1,
    parameter bit ECC_EN = 1'b1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        ready_i,
    input  logic        [  PHASE_W-1:0] phase_i,
    input  logic        [   SLOT_W-1:0] slot_i,
    input  logic                        psel_i,
    input  logic                        penable_i,
    input  logic                        pwrite_i,
    input  logic        [         11:0] paddr_i,
    input  logic        [         31:0] pwdata_i,
    input  logic        [          3:0] pstrb_i,
    input  logic        [          2:0] pprot_i,
    output logic        [         31:0] prdata_o,
    output logic                        pready_o,
    output logic                        pslverr_o,
    input  drop_count_t [NUM_PORTS-1:0] drop_count_i,

    // Error path
    input ecc_report_t [NUM_PORTS-1:0] in_data_report_i,
    input ecc_report_t [NUM_PORTS-1:0] in_queue_report_i,
    input ecc_report_t [NUM_PORTS-1:0] out_data_report_i,
    input ecc_report_t [NUM_PORTS-1:0] out_queue_report_i,
    input logic        [NUM_PORTS-1:0] flush_start_i,
    input logic        [NUM_PORTS-1:0] out_flush_start_i,
    input drop_event_t [NUM_PORTS-1:0] drop_event_i,

    // Plane fence after reset, and beats discarded at each output
    input logic [$bits(plane_fence_e)-1:0] plane_fence_i,
    input logic [NUM_PORTS-1:0][NUM_PLANES-1:0] fenced_beat_i,

    // Statistics counter reads
    output logic                    stats_req_o,
    output logic [      PORT_W-1:0] stats_port_o,
    output logic [STAT_INDEX_W-1:0] stats_index_o,
    output logic                    stats_high_o,
    input  logic [            31:0] stats_rdata_i,
    input  logic                    stats_ack_i,

    // Port disable, discard and drain status
    output logic [NUM_PORTS-1:0] port_disable_o,
    output logic [NUM_PORTS-1:0] port_discard_o,
    input  logic [NUM_PORTS-1:0] in_drained_i,
    input  logic [NUM_PORTS-1:0] out_drained_i,
    input  logic [NUM_PORTS-1:0] drained_edge_i,

    output cfg_t cfg_o,
    output cfg_t cfg_next_o,
    output logic irq_o,
    output logic irq_fatal_o
);

  // Bus geometry
  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned BYTE_OFFSET_W = 2;
  localparam int unsigned PAGE_W = 4;
  localparam int unsigned WORD_W = ADDR_W - PAGE_W - BYTE_OFFSET_W;

  // Address map pages. The copy drop counters take the upper half of theirs.
  localparam logic [PAGE_W-1:0] PAGE_GLOBAL = 4'h0;
  localparam logic [PAGE_W-1:0] PAGE_SHADOW = 4'h1;
  localparam logic [PAGE_W-1:0] PAGE_ACTIVE = 4'h2;
  localparam logic [PAGE_W-1:0] PAGE_STATS = 4'h8;
  localparam logic [PAGE_W-1:0] PAGE_FENCED = 4'h9;
  localparam logic [PAGE_W-1:0] PAGE_STATS_UPPER = 4'hA;
  localparam logic [PAGE_W-1:0] PAGE_DISABLED_DROP = 4'h3;
  localparam int unsigned DISABLED_HALF_BIT = BYTE_OFFSET_W + PORT_W;

  // Discarded beat counters, 8 bytes per output
  localparam int unsigned FENCED_PLANE_BIT = 2;
  localparam int unsigned FENCED_PORT_LSB = 3;

  // Statistics windows, 8 bytes per counter
  localparam int unsigned STATS_HIGH_BIT = 2;
  localparam int unsigned STATS_INDEX_LSB = 3;
  localparam int unsigned STATS_WINDOW_W = STAT_INDEX_W - 1;
  localparam int unsigned STATS_UPPER_COUNTERS = 4;

  // Window reads complete after a fixed number of wait states, the bound of the counter frame
  localparam int unsigned STATS_WAIT = 6;
  localparam int unsigned STATS_WAIT_W = 3;

  // Drop counter block, 0x400 to 0x7FF
  localparam int unsigned DROP_SELECT_W = 2;
  localparam logic [DROP_SELECT_W-1:0] DROP_SELECT = 2'b01;
  localparam int unsigned DROP_WORD_W = 3;
  localparam int unsigned DROP_WORDS = 4 + NUM_CLASSES;
  localparam int unsigned DROP_PORT_LSB = BYTE_OFFSET_W + DROP_WORD_W;

  // Global registers
  localparam logic [WORD_W-1:0] WORD_ID = 6'd0;
  localparam logic [WORD_W-1:0] WORD_BUILD = 6'd1;
  localparam logic [WORD_W-1:0] WORD_CTRL = 6'd2;
  localparam logic [WORD_W-1:0] WORD_SLOT = 6'd3;
  localparam logic [WORD_W-1:0] WORD_STATS_PORT = 6'd4;
  localparam logic [WORD_W-1:0] WORD_IRQ_STATUS = 6'd5;
  localparam logic [WORD_W-1:0] WORD_IRQ_ENABLE = 6'd6;
  localparam logic [WORD_W-1:0] WORD_FLUSH_PORTS = 6'd7;
  localparam logic [WORD_W-1:0] WORD_ERR_LOG = 6'd8;
  localparam logic [WORD_W-1:0] WORD_ERR_ADDR = 6'd9;
  localparam logic [WORD_W-1:0] WORD_ERR_SYNDROME = 6'd10;
  localparam logic [WORD_W-1:0] WORD_FLUSH_OUTPUTS = 6'd11;
  localparam logic [WORD_W-1:0] WORD_PLANE_STATUS = 6'd12;
  localparam logic [WORD_W-1:0] WORD_PORT_DISABLE = 6'd16;
  localparam logic [WORD_W-1:0] WORD_PORT_DISCARD = 6'd17;
  localparam logic [WORD_W-1:0] WORD_PORT_IN_DRAINED = 6'd18;
  localparam logic [WORD_W-1:0] WORD_PORT_OUT_DRAINED = 6'd19;

  // PLANE_STATUS fields
  localparam int unsigned PLANE_DRAINED_BIT = 8;

  // Fence field, whose value 3 would name both planes
  localparam int unsigned FENCE_W = $bits(plane_fence_e);
  localparam logic [FENCE_W-1:0] FENCE_BOTH = 2'b11;

  // Interrupt and error log registers, counted from IRQ_STATUS
  localparam int unsigned ERROR_INDEX_W = 3;

  // Block identifier and version
  localparam id_reg_t ID_VALUE = '{identifier: 16'h454D, major: 8'd1, minor: 8'd8};

  localparam int unsigned BUILD_VOQ_W = 12;
  localparam logic [DATA_W-1:0] BUILD_VALUE = {
    4'd0, BUILD_VOQ_W'(VOQ_CELLS / 4), 5'd0, ECC_EN, STATS_EN, MCAST_EN, 8'(NUM_PORTS)
  };

  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(SLOT_CYCLES - 1);

  // Limits applied on commit
  localparam logic [2:0] THRESH_COUNT_MAX = 3'(MAX_THRESH);
  localparam logic [CAP_W-1:0] CAP_MIN = 4'd1;
  localparam logic [CAP_W-1:0] CAP_MAX = CAP_W'(MAX_ITER);
  localparam logic [AGE_W-1:0] AGE_LIMIT_MIN = AGE_W'(1);
  localparam logic [QUANTUM_W-1:0] QUANTUM_MIN = QUANTUM_W'(1);

  // Configuration registers, in address order
  typedef enum logic [4:0] {
    CFG_THRESH_COUNT   = 5'd0,
    CFG_THRESH0        = 5'd1,
    CFG_THRESH1        = 5'd2,
    CFG_THRESH2        = 5'd3,
    CFG_THRESH3        = 5'd4,
    CFG_CAPS           = 5'd5,
    CFG_ADMIT_SHIFT    = 5'd6,
    CFG_CREDIT_RESERVE = 5'd7,
    CFG_XOFF_LEVEL     = 5'd8,
    CFG_XON_LEVEL      = 5'd9,
    CFG_AGE_LIMIT      = 5'd10,
    CFG_EGRESS_MODE    = 5'd11,
    CFG_QUANTUM        = 5'd12,
    CFG_PLANE_FENCE    = 5'd13,
    CFG_WEIGHT         = 5'd14,
    CFG_WAIT_THRESH0   = 5'd15,
    CFG_WAIT_THRESH1   = 5'd16,
    CFG_WAIT_THRESH2   = 5'd17,
    CFG_WAIT_THRESH3   = 5'd18
  } cfg_reg_e;

  localparam int unsigned CFG_REGS = 19;
  localparam int unsigned CFG_INDEX_W = $bits(cfg_reg_e);
  localparam int unsigned CAPS_TOTAL_LSB = 8;
  localparam int unsigned ADMIT_SHIFT_W = 4;
  localparam int unsigned RESERVE_STRIDE = 8;
  localparam int unsigned QUANTUM_STRIDE = 8;

  // Register image of one configuration word
  function automatic logic [DATA_W-1:0] cfg_word(cfg_t cfg, cfg_reg_e index);
    logic [DATA_W-1:0] image;
    image = '0;
    case (index)
      CFG_THRESH_COUNT: image[2:0] = cfg.thresh_count;
      CFG_THRESH0: image[OCC_W-1:0] = cfg.thresh[0];
      CFG_THRESH1: image[OCC_W-1:0] = cfg.thresh[1];
      CFG_THRESH2: image[OCC_W-1:0] = cfg.thresh[2];
      CFG_THRESH3: image[OCC_W-1:0] = cfg.thresh[3];
      CFG_CAPS: begin
        image[CAP_W-1:0] = cfg.band_cap;
        image[CAPS_TOTAL_LSB+:CAP_W] = cfg.total_cap;
      end
      CFG_ADMIT_SHIFT: begin
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
          image[ADMIT_SHIFT_W*cls+:ADMIT_SHIFT_W] = cfg.admit_shift[cls];
        end
      end
      CFG_CREDIT_RESERVE: begin
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
          image[RESERVE_STRIDE*cls+:CREDIT_W] = cfg.credit_reserve[cls];
        end
      end
      CFG_XOFF_LEVEL: image[OCC_W-1:0] = cfg.xoff_level;
      CFG_XON_LEVEL: image[OCC_W-1:0] = cfg.xon_level;
      CFG_AGE_LIMIT: image[AGE_W-1:0] = cfg.age_limit;
      CFG_EGRESS_MODE: image[NUM_CLASSES-1:0] = cfg.strict;
      CFG_QUANTUM: begin
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
          image[QUANTUM_STRIDE*cls+:QUANTUM_W] = cfg.quantum[cls];
        end
      end
      CFG_PLANE_FENCE: image[FENCE_W-1:0] = cfg.plane_fence;
      CFG_WEIGHT: image[0] = cfg.weight;
      CFG_WAIT_THRESH0: image[AGE_W-1:0] = cfg.wait_thresh[0];
      CFG_WAIT_THRESH1: image[AGE_W-1:0] = cfg.wait_thresh[1];
      CFG_WAIT_THRESH2: image[AGE_W-1:0] = cfg.wait_thresh[2];
      CFG_WAIT_THRESH3: image[AGE_W-1:0] = cfg.wait_thresh[3];
      default: image = '0;
    endcase
    return image;
  endfunction

  // Byte-masked write of one configuration word
  function automatic cfg_t cfg_write(cfg_t cfg, cfg_reg_e index, logic [DATA_W-1:0] data,
                                     logic [DATA_W-1:0] mask);
    logic [DATA_W-1:0] merged;
    cfg_t result;
    merged = (cfg_word(cfg, index) & ~mask) | (data & mask);
    result = cfg;
    case (index)
      CFG_THRESH_COUNT: result.thresh_count = merged[2:0];
      CFG_THRESH0: result.thresh[0] = merged[OCC_W-1:0];
      CFG_THRESH1: result.thresh[1] = merged[OCC_W-1:0];
      CFG_THRESH2: result.thresh[2] = merged[OCC_W-1:0];
      CFG_THRESH3: result.thresh[3] = merged[OCC_W-1:0];
      CFG_CAPS: begin
        result.band_cap  = merged[CAP_W-1:0];
        result.total_cap = merged[CAPS_TOTAL_LSB+:CAP_W];
      end
      CFG_ADMIT_SHIFT: begin
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
          result.admit_shift[cls] = merged[ADMIT_SHIFT_W*cls+:ADMIT_SHIFT_W];
        end
      end
      CFG_CREDIT_RESERVE: begin
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
          result.credit_reserve[cls] = merged[RESERVE_STRIDE*cls+:CREDIT_W];
        end
      end
      CFG_XOFF_LEVEL: result.xoff_level = merged[OCC_W-1:0];
      CFG_XON_LEVEL: result.xon_level = merged[OCC_W-1:0];
      CFG_AGE_LIMIT: result.age_limit = merged[AGE_W-1:0];
      CFG_EGRESS_MODE: result.strict = merged[NUM_CLASSES-1:0];
      CFG_QUANTUM: begin
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
          result.quantum[cls] = merged[QUANTUM_STRIDE*cls+:QUANTUM_W];
        end
      end
      CFG_PLANE_FENCE: result.plane_fence = plane_fence_e'(merged[FENCE_W-1:0]);
      CFG_WEIGHT: result.weight = weight_e'(merged[0]);
      CFG_WAIT_THRESH0: result.wait_thresh[0] = merged[AGE_W-1:0];
      CFG_WAIT_THRESH1: result.wait_thresh[1] = merged[AGE_W-1:0];
      CFG_WAIT_THRESH2: result.wait_thresh[2] = merged[AGE_W-1:0];
      CFG_WAIT_THRESH3: result.wait_thresh[3] = merged[AGE_W-1:0];
      default: result = cfg;
    endcase
    return result;
  endfunction

  function automatic logic [CAP_W-1:0] limit_cap(logic [CAP_W-1:0] cap);
    if (cap == '0) begin
      return CAP_MIN;
    end else if (cap > CAP_MAX) begin
      return CAP_MAX;
    end
    return cap;
  endfunction

  // Shadow to active copy with range limits
  function automatic cfg_t limit_cfg(cfg_t cfg);
    cfg_t result;
    result = cfg;
    if (cfg.thresh_count == '0) begin
      result.thresh_count = 3'd1;
    end else if (cfg.thresh_count > THRESH_COUNT_MAX) begin
      result.thresh_count = THRESH_COUNT_MAX;
    end
    result.band_cap  = limit_cap(cfg.band_cap);
    result.total_cap = limit_cap(cfg.total_cap);
    if (cfg.age_limit == '0) begin
      result.age_limit = AGE_LIMIT_MIN;
    end
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      if (cfg.quantum[cls] == '0) begin
        result.quantum[cls] = QUANTUM_MIN;
      end
    end
    return result;
  endfunction

  logic                     setup;
  logic                     access;
  logic [       PAGE_W-1:0] page;
  logic [       WORD_W-1:0] word;
  logic                     aligned;
  logic                     cfg_mapped;
  logic [       PORT_W-1:0] drop_port;
  logic [  DROP_WORD_W-1:0] drop_word;
  logic                     drop_mapped;
  logic                     stats_hit;
  logic                     stats_port_hit;
  logic                     stats_port_present;
  logic [       PORT_W-1:0] fenced_port;
  logic [       DATA_W-1:0] fenced_value;
  logic                     fence_refused;
  logic [       PORT_W-1:0] disabled_port;
  logic                     disabled_mapped;

  logic                     mapped;
  logic                     writable;
  logic                     shadow_hit;
  logic                     ctrl_hit;
  logic [       DATA_W-1:0] read_value;
  logic [       DATA_W-1:0] drop_value;
  logic [       DATA_W-1:0] drop_words         [MAX_PORTS][DROP_WORDS];

  logic [       DATA_W-1:0] rdata_q;
  logic                     error_q;
  logic                     write_shadow_q;
  logic                     write_ctrl_q;
  logic [       WORD_W-1:0] word_q;
  logic [       DATA_W-1:0] write_mask;

  logic                     commit_write;
  logic                     copy;
  logic                     pending_d;
  logic                     pending_q;
  cfg_t                     shadow_d;
  cfg_t                     shadow_q;
  cfg_t                     active_d;
  cfg_t                     active_q;

  // Plane fence and status
  logic                     started_q;
  logic                     plane_drained;
  logic                     plane_drained_set;
  logic [       DATA_W-1:0] plane_status_value;

  // Statistics access
  logic [       PORT_W-1:0] stats_port_d;
  logic [       PORT_W-1:0] stats_port_q;
  logic                     write_stats_port_q;
  logic                     stats_wait_q;
  logic [ STATS_WAIT_W-1:0] stats_count_q;
  logic                     stats_answered_q;
  logic [ STAT_INDEX_W-1:0] stats_index_q;
  logic                     stats_high_q;

  // Interrupt and error log registers
  logic                     error_hit;
  logic [ERROR_INDEX_W-1:0] error_index;
  logic [       DATA_W-1:0] error_value;
  logic                     error_writable;
  logic                     write_error_q;

  // Port disable and discard
  logic                     port_disable_hit;
  logic                     write_disable_q;
  logic [    NUM_PORTS-1:0] port_disable_q;
  logic                     port_discard_hit;
  logic                     write_discard_q;
  logic [    NUM_PORTS-1:0] port_discard_q;

  logic                     unused_pprot;

  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;

  // Split the address
  assign aligned = (paddr_i[BYTE_OFFSET_W-1:0] == '0);
  assign page = paddr_i[ADDR_W-1-:PAGE_W];
  assign word = paddr_i[BYTE_OFFSET_W+:WORD_W];
  assign cfg_mapped = (32'(word) < CFG_REGS);
  assign drop_port = paddr_i[DROP_PORT_LSB+:PORT_W];
  assign drop_word = paddr_i[BYTE_OFFSET_W+:DROP_WORD_W];
  assign drop_mapped = (paddr_i[ADDR_W-1-:DROP_SELECT_W] == DROP_SELECT)
      && (32'(drop_word) < DROP_WORDS) && (32'(drop_port) < NUM_PORTS);
  assign fenced_port = paddr_i[FENCED_PORT_LSB+:PORT_W];
  assign disabled_port = paddr_i[BYTE_OFFSET_W+:PORT_W];
  assign disabled_mapped = (page == PAGE_DISABLED_DROP) && paddr_i[DISABLED_HALF_BIT]
      && (32'(disabled_port) < NUM_PORTS);

  // Statistics registers exist only in a build with statistics
  assign stats_hit = STATS_EN && ((page == PAGE_STATS) || ((page == PAGE_STATS_UPPER)
      && (32'(paddr_i[STATS_INDEX_LSB+:STATS_WINDOW_W]) < STATS_UPPER_COUNTERS)));
  assign stats_port_present = (32'(stats_port_q) < NUM_PORTS);

  // Arrange the drop counters as words, absent ports tied to zero
  logic [MAX_PORTS-1:0][DATA_W-1:0] disabled_words;
  for (genvar port = 0; port < MAX_PORTS; port++) begin : g_drop_words
    if (port < NUM_PORTS) begin : g_present
      assign drop_words[port][0] = drop_count_i[port].crc;
      assign drop_words[port][1] = drop_count_i[port].dest;
      assign drop_words[port][2] = drop_count_i[port].framing;
      for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_admit
        assign drop_words[port][3+cls] = drop_count_i[port].admit[cls];
      end
      assign drop_words[port][3+NUM_CLASSES] = drop_count_i[port].flush;
      assign disabled_words[port] = drop_count_i[port].disabled;
    end else begin : g_absent
      for (genvar index = 0; index < DROP_WORDS; index++) begin : g_word
        assign drop_words[port][index] = '0;
      end
      assign disabled_words[port] = '0;
    end
  end

  assign drop_value = (32'(drop_word) < DROP_WORDS) ? drop_words[drop_port][drop_word] : '0;

  // Decode the setup-phase address
  always_comb begin
    mapped = 1'b0;
    writable = 1'b0;
    shadow_hit = 1'b0;
    ctrl_hit = 1'b0;
    error_hit = 1'b0;
    stats_port_hit = 1'b0;
    port_disable_hit = 1'b0;
    port_discard_hit = 1'b0;
    read_value = '0;
    if (!aligned) begin
      mapped = 1'b0;
    end else if (drop_mapped) begin
      mapped = 1'b1;
      read_value = drop_value;
    end else if (disabled_mapped) begin
      mapped = 1'b1;
      read_value = disabled_words[disabled_port];
    end else if (page == PAGE_GLOBAL) begin
      case (word)
        WORD_ID: begin
          mapped = 1'b1;
          read_value = ID_VALUE;
        end
        WORD_BUILD: begin
          mapped = 1'b1;
          read_value = BUILD_VALUE;
        end
        WORD_CTRL: begin
          mapped = 1'b1;
          writable = 1'b1;
          ctrl_hit = 1'b1;
          read_value = DATA_W'(pending_q);
        end
        WORD_SLOT: begin
          mapped = 1'b1;
          read_value = DATA_W'(slot_i);
        end
        WORD_STATS_PORT: begin
          mapped = STATS_EN;
          writable = STATS_EN;
          stats_port_hit = STATS_EN;
          read_value = STATS_EN ? DATA_W'(stats_port_q) : '0;
        end
        WORD_PLANE_STATUS: begin
          mapped = 1'b1;
          read_value = plane_status_value;
        end
        WORD_PORT_DISABLE: begin
          mapped = 1'b1;
          writable = 1'b1;
          port_disable_hit = 1'b1;
          read_value = DATA_W'(port_disable_q);
        end
        WORD_PORT_DISCARD: begin
          mapped = 1'b1;
          writable = 1'b1;
          port_discard_hit = 1'b1;
          read_value = DATA_W'(port_discard_q);
        end
        WORD_PORT_IN_DRAINED: begin
          mapped = 1'b1;
          read_value = DATA_W'(in_drained_i & port_disable_q);
        end
        WORD_PORT_OUT_DRAINED: begin
          mapped = 1'b1;
          read_value = DATA_W'(out_drained_i & port_disable_q);
        end
        WORD_IRQ_STATUS, WORD_IRQ_ENABLE, WORD_FLUSH_PORTS, WORD_ERR_LOG, WORD_ERR_ADDR,
        WORD_ERR_SYNDROME, WORD_FLUSH_OUTPUTS: begin
          mapped = 1'b1;
          writable = error_writable;
          error_hit = 1'b1;
          read_value = error_value;
        end
        default: mapped = 1'b0;
      endcase
    end else if (page == PAGE_FENCED) begin
      mapped = (32'(fenced_port) < NUM_PORTS);
      read_value = fenced_value;
    end else if (stats_hit) begin
      // The window takes reads only, and only for a port that is built
      mapped = stats_port_present;
    end else if (page == PAGE_SHADOW && cfg_mapped) begin
      mapped = 1'b1;
      writable = 1'b1;
      shadow_hit = 1'b1;
      read_value = cfg_word(shadow_q, cfg_reg_e'(word[CFG_INDEX_W-1:0]));
    end else if (page == PAGE_ACTIVE && cfg_mapped) begin
      mapped = 1'b1;
      read_value = cfg_word(active_q, cfg_reg_e'(word[CFG_INDEX_W-1:0]));
    end
  end

  // Refuse a write that would fence both planes. APB holds the write data from the setup phase
  // on, so the refusal is registered there and pslverr_o stays a flop output.
  assign fence_refused = shadow_hit && (word == WORD_W'(CFG_PLANE_FENCE)) && pstrb_i[0]
      && (pwdata_i[FENCE_W-1:0] == FENCE_BOTH);

  // Register the response during the setup phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      error_q <= 1'b0;
      write_shadow_q <= 1'b0;
      write_ctrl_q <= 1'b0;
      write_stats_port_q <= 1'b0;
      write_error_q <= 1'b0;
      write_disable_q <= 1'b0;
      write_discard_q <= 1'b0;
      word_q <= '0;
    end else if (setup) begin
      rdata_q <= (pwrite_i || !mapped) ? '0 : read_value;
      error_q <= !mapped || (pwrite_i && (!writable || fence_refused));
      write_shadow_q <= pwrite_i && shadow_hit && !fence_refused;
      write_ctrl_q <= pwrite_i && ctrl_hit;
      write_stats_port_q <= pwrite_i && stats_port_hit;
      write_error_q <= pwrite_i && error_hit && error_writable;
      write_disable_q <= pwrite_i && port_disable_hit;
      write_discard_q <= pwrite_i && port_discard_hit;
      word_q <= word;
    end else begin
      if (stats_ack_i) begin
        rdata_q <= stats_rdata_i;
      end
      error_q <= 1'b0;
      write_shadow_q <= 1'b0;
      write_ctrl_q <= 1'b0;
      write_stats_port_q <= 1'b0;
      write_error_q <= 1'b0;
      write_disable_q <= 1'b0;
      write_discard_q <= 1'b0;
    end
  end

  // Start a window read in the setup phase and hold the request until the answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_wait_q <= 1'b0;
      stats_count_q <= '0;
      stats_answered_q <= 1'b0;
      stats_index_q <= '0;
      stats_high_q <= 1'b0;
    end else if (setup) begin
      stats_wait_q <= stats_hit && stats_port_present && !pwrite_i && aligned;
      stats_count_q <= '0;
      stats_answered_q <= 1'b0;
      stats_index_q <= {page == PAGE_STATS_UPPER, paddr_i[STATS_INDEX_LSB+:STATS_WINDOW_W]};
      stats_high_q <= paddr_i[STATS_HIGH_BIT];
    end else begin
      if (access && pready_o) begin
        stats_wait_q <= 1'b0;
      end else if (access && stats_wait_q) begin
        stats_count_q <= stats_count_q + 1'b1;
      end
      if (stats_ack_i) begin
        stats_answered_q <= 1'b1;
      end
    end
  end

  // Counter read request
  assign stats_req_o = stats_wait_q && !stats_answered_q;
  assign stats_port_o = stats_port_q;
  assign stats_index_o = stats_index_q;
  assign stats_high_o = stats_high_q;

  assign prdata_o = rdata_q;
  assign pslverr_o = error_q;

  // The reset synchronizer's ready copy is high from the first cycle out of reset
  assign pready_o = ready_i && !(stats_wait_q && (32'(stats_count_q) < STATS_WAIT));

  // Write the counter window port in the access phase
  always_comb begin
    stats_port_d = stats_port_q;
    if (access && write_stats_port_q && pstrb_i[0]) begin
      stats_port_d = pwdata_i[PORT_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_port_q <= '0;
    end else begin
      stats_port_q <= stats_port_d;
    end
  end

  // Byte mask of a write
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < STRB_W; byte_index++) begin
      write_mask[8*byte_index+:8] = {8{pstrb_i[byte_index]}};
    end
  end

  // Load the fence that holds after reset, 3 counting as none
  plane_fence_e fence_at_reset;

  assign fence_at_reset = (plane_fence_i == FENCE_BOTH) ? FENCE_NONE : plane_fence_e'(plane_fence_i);

  // Write the shadow set in the access phase
  always_comb begin
    shadow_d = shadow_q;
    if (access && write_shadow_q) begin
      shadow_d = cfg_write(shadow_q, cfg_reg_e'(word_q[CFG_INDEX_W-1:0]), pwdata_i, write_mask);
    end
    if (!started_q) begin
      shadow_d.plane_fence = fence_at_reset;
    end
  end

  // Commit at the end of the next phase 7
  assign commit_write = access && write_ctrl_q && pstrb_i[0] && pwdata_i[0];
  assign copy = pending_q && (phase_i == PHASE_LAST);
  assign pending_d = (pending_q && !copy) || commit_write;

  always_comb begin
    active_d = copy ? limit_cfg(shadow_q) : active_q;
    if (!started_q) begin
      active_d.plane_fence = fence_at_reset;
    end
  end

  // Cycle 0 is the only one with started_q low
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      started_q <= 1'b0;
      shadow_q  <= CFG_RESET;
      active_q  <= CFG_RESET;
    end else begin
      pending_q <= pending_d;
      started_q <= 1'b1;
      shadow_q  <= shadow_d;
      active_q  <= active_d;
    end
  end

  // The request slices keep their own copies of the active set, loaded from its next state
  assign cfg_o = active_q;
  assign cfg_next_o = active_d;

  // Write PORT_DISABLE in the access phase, outside the shadow set
  logic                 port_disable_write;
  logic [NUM_PORTS-1:0] port_disable_d;

  assign port_disable_write = access && write_disable_q;

  always_comb begin
    port_disable_d = port_disable_q;
    if (port_disable_write) begin
      port_disable_d = (port_disable_q & ~write_mask[NUM_PORTS-1:0])
          | (pwdata_i[NUM_PORTS-1:0] & write_mask[NUM_PORTS-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_disable_q <= '0;
    end else begin
      port_disable_q <= port_disable_d;
    end
  end

  assign port_disable_o = port_disable_q;

  // A drain ends in both directions one edge after its second bit, unless the port was enabled
  logic port_drained;

  assign port_drained = |(drained_edge_i & port_disable_q);

  // Write PORT_DISCARD the same way
  logic                 port_discard_write;
  logic [NUM_PORTS-1:0] port_discard_d;

  assign port_discard_write = access && write_discard_q;

  always_comb begin
    port_discard_d = port_discard_q;
    if (port_discard_write) begin
      port_discard_d = (port_discard_q & ~write_mask[NUM_PORTS-1:0])
          | (pwdata_i[NUM_PORTS-1:0] & write_mask[NUM_PORTS-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_discard_q <= '0;
    end else begin
      port_discard_q <= port_discard_d;
    end
  end

  assign port_discard_o = port_discard_q;

  // Drained bit and discarded beat counters
  emb_plane_status #(
      .NUM_PORTS(NUM_PORTS)
  ) u_plane_status (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fence_i      (active_q.plane_fence),
      .next_fence_i (shadow_q.plane_fence),
      .copy_i       (copy),
      .drained_o    (plane_drained),
      .drained_set_o(plane_drained_set),
      .fenced_beat_i(fenced_beat_i),
      .read_port_i  (fenced_port),
      .read_plane_i (paddr_i[FENCED_PLANE_BIT]),
      .read_count_o (fenced_value)
  );

  always_comb begin
    plane_status_value = '0;
    plane_status_value[FENCE_W-1:0] = active_q.plane_fence;
    plane_status_value[PLANE_DRAINED_BIT] = plane_drained;
  end

  // Interrupts and error log
  assign error_index = ERROR_INDEX_W'(word - WORD_IRQ_STATUS);

  emb_err_log #(
      .NUM_PORTS(NUM_PORTS),
      .ECC_EN   (ECC_EN),
      .INDEX_W  (ERROR_INDEX_W)
  ) u_err_log (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .index_i           (error_index),
      .rdata_o           (error_value),
      .writable_o        (error_writable),
      .write_i           (access && write_error_q),
      .write_index_i     (ERROR_INDEX_W'(word_q - WORD_IRQ_STATUS)),
      .wdata_i           (pwdata_i),
      .wmask_i           (write_mask),
      .in_data_report_i  (in_data_report_i),
      .in_queue_report_i (in_queue_report_i),
      .out_data_report_i (out_data_report_i),
      .out_queue_report_i(out_queue_report_i),
      .flush_start_i     (flush_start_i),
      .out_flush_start_i (out_flush_start_i),
      .drop_event_i      (drop_event_i),
      .fenced_beat_i     (fenced_beat_i),
      .plane_drained_i   (plane_drained_set),
      .port_drained_i    (port_drained),
      .irq_o             (irq_o),
      .irq_fatal_o       (irq_fatal_o)
  );

  assign unused_pprot = ^pprot_i;

  // APB protocol
  `EMB_ASSERT(a_enable_after_setup, penable_i |-> $past(setup) || $past(access && !pready_o))
  `EMB_ASSERT(a_access_follows_setup, $past(setup) |-> access)
  `EMB_ASSERT(a_addr_stable, access |-> $stable(paddr_i) && $stable(pwrite_i))
  `EMB_ASSERT(a_error_in_access, pslverr_o |-> access)
  `EMB_ASSERT(a_held_while_waiting, access && !pready_o |=> access)

  // Write data and strobes hold through wait states of a write only, because a read ignores them
  logic write_waiting;

  assign write_waiting = access && pwrite_i && !pready_o;

  `EMB_ASSERT(a_write_data_held, write_waiting |=> $stable(pwdata_i) && $stable(pstrb_i))

  // Wait states only for a window read, answered before it completes
  `EMB_ASSERT(a_wait_only_window, access && !pready_o |-> stats_wait_q && !pslverr_o)
  `EMB_ASSERT(a_answer_in_time, access && pready_o && stats_wait_q |-> stats_answered_q)
  `EMB_ASSERT(a_no_stats_build, STATS_EN || !(stats_req_o || stats_wait_q))

  // Counter read handshake
  `EMB_ASSERT(a_stats_req_held, stats_req_o && !stats_ack_i |=> stats_req_o)
  `EMB_ASSERT(a_stats_req_stable, stats_req_o && $past(stats_req_o) |-> $stable(stats_port_o)
                                  && $stable(stats_index_o) && $stable(stats_high_o))
  `EMB_ASSERT(a_stats_ack_on_req, stats_ack_i |-> stats_req_o)

  // Active set moves only at a slot boundary
  `EMB_ASSERT(a_active_at_boundary, started_q && (phase_i != PHASE_LAST) |=> $stable(active_q))
  `EMB_ASSERT(
      a_active_in_range,
      active_q.thresh_count >= 3'd1 && active_q.thresh_count <= THRESH_COUNT_MAX && active_q.band_cap >= CAP_MIN && active_q.band_cap <= CAP_MAX && active_q.total_cap >= CAP_MIN && active_q.total_cap <= CAP_MAX && active_q.age_limit != '0)
  `EMB_ASSERT(a_commit_marks, commit_write |=> pending_q)

  // Fence load, range and refused writes
  `EMB_ASSERT(a_shadow_fence_at_reset, !started_q |=> shadow_q.plane_fence == $past(fence_at_reset))
  `EMB_ASSERT(a_active_fence_at_reset, !started_q |=> active_q.plane_fence == $past(fence_at_reset))
  `EMB_ASSERT(a_shadow_one_plane, FENCE_W'(shadow_q.plane_fence) != FENCE_BOTH)
  `EMB_ASSERT(a_active_one_plane, FENCE_W'(active_q.plane_fence) != FENCE_BOTH)
  `EMB_ASSERT(a_fence_refused, setup && pwrite_i && fence_refused |=> pslverr_o)
  `EMB_ASSERT(a_error_keeps_shadow, pslverr_o |=> $stable(shadow_q))
  `EMB_ASSERT(a_write_data_stable, $past(setup) && pwrite_i |-> $stable({pwdata_i, pstrb_i}))

  // PORT_DISABLE changes only in the access phase of its own write
  `EMB_ASSERT(a_disable_by_write, $changed(port_disable_q) |-> $past(port_disable_write))
  `EMB_ASSERT(a_discard_by_write, $changed(port_discard_q) |-> $past(port_discard_write))

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_quantum_check
    `EMB_ASSERT(a_quantum_in_range, active_q.quantum[cls] != '0)
  end

endmodule
