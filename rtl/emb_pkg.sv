// Embrun-CIOQ shared definitions

package emb_pkg;

  // Port and class sizes
  localparam int unsigned MAX_PORTS = 32;
  localparam int unsigned PORT_W = 5;
  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned CLASS_W = 2;

  // Cell geometry
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned ROW_W = 512;
  localparam int unsigned HDR_W = 128;
  localparam int unsigned BEATS_PER_CELL = 8;
  localparam int unsigned ROWS_PER_CELL = 4;
  localparam int unsigned BEAT_IDX_W = 3;
  localparam int unsigned ROW_IDX_W = 2;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned NUM_PLANES = 2;

  // Slot timing
  localparam int unsigned SLOT_CYCLES = 8;
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned SLOT_W = 16;

  // Occupancy counts cover a full input buffer (1024 cells)
  localparam int unsigned OCC_W = 11;

  // Bands: 0 is no request, 1 to 4 are threshold bands, 5 is the promoted band
  localparam int unsigned MAX_THRESH = 4;
  localparam int unsigned BAND_W = 3;
  localparam logic [BAND_W-1:0] BAND_NONE = 3'd0;
  localparam logic [BAND_W-1:0] BAND_TOP = 3'd5;

  // Iteration caps
  localparam int unsigned MAX_ITER = 8;
  localparam int unsigned CAP_W = 4;

  // Egress credit counts cover one egress bank (64 cells)
  localparam int unsigned CREDIT_W = 7;

  // Drop counters
  localparam int unsigned COUNT_W = 32;

  // Arrival stamps are the slot number modulo 2^AGE_W
  localparam int unsigned AGE_W = 10;

  // Multicast cells visible to the multicast step per input and class
  localparam int unsigned MCAST_WINDOW = 3;

  // Statistics counters per port, addressed by kind and class, 36 in two windows
  localparam int unsigned STAT_INDEX_W = 6;

  // Deficit round robin quantum, in cells
  localparam int unsigned QUANTUM_W = 8;

  // Error log fields, wide enough for the largest protected memory
  localparam int unsigned ECC_ADDR_W = 12;
  localparam int unsigned ECC_SYNDROME_W = 11;
  localparam int unsigned ECC_COUNT_W = 3;

  // Interrupt status bits
  localparam int unsigned IRQ_W = 9;
  localparam int unsigned IRQ_CORRECTED = 0;
  localparam int unsigned IRQ_POISONED = 1;
  localparam int unsigned IRQ_EGRESS_UNCORRECTABLE = 2;
  localparam int unsigned IRQ_INGRESS_DROP = 3;
  localparam int unsigned IRQ_FLUSH = 4;
  localparam int unsigned IRQ_OUTPUT_FLUSH = 5;
  localparam int unsigned IRQ_PLANE_DRAINED = 6;
  localparam int unsigned IRQ_FENCED_BEAT = 7;
  localparam int unsigned IRQ_PORT_DRAINED = 8;
  localparam logic [IRQ_W-1:0] IRQ_FATAL_MASK = 9'b0_0011_0000;
  localparam logic [IRQ_W-1:0] IRQ_ENABLE_RESET = IRQ_FATAL_MASK;

  // Cycles from the first flush cycle to the reset of the input's queues
  localparam int unsigned FLUSH_CYCLES = 8;

  // Cycles from the first output flush cycle to the reset of the output's
  // queues, long enough for every cell issued before the flush to arrive
  localparam int unsigned OUTPUT_FLUSH_CYCLES = 20;

  // Cycles from the copy cycle of a fence change to the last row written at
  // the egress by the last issue made before the change
  localparam int unsigned PLANE_DRAIN_CYCLES = 11;

  // Cycles after the issue step in which its cells are still on the way to the egress buffer,
  // counted from the cycle after the one that shows the issued transfer
  localparam int unsigned DRAIN_FLIGHT_CYCLES = 19;

  // Crossbar plane fence
  typedef enum logic [1:0] {
    FENCE_NONE   = 2'd0,
    FENCE_PLANE0 = 2'd1,
    FENCE_PLANE1 = 2'd2
  } plane_fence_e;

  // Weight that sets the band of a queue
  typedef enum logic {
    WEIGHT_OCCUPANCY = 1'b0,
    WEIGHT_WAIT      = 1'b1
  } weight_e;

  // Planes that a fence leaves in use
  function automatic logic [NUM_PLANES-1:0] planes_in_use(input plane_fence_e fence);
    unique case (fence)
      FENCE_PLANE0: return 2'b10;
      FENCE_PLANE1: return 2'b01;
      default:      return 2'b11;
    endcase
  endfunction

  // Plane that carries a cell read from a bank: the bank's own plane unless it is out of use
  function automatic logic plane_of(input logic bank, input logic [NUM_PLANES-1:0] open);
    return open[bank] ? bank : !bank;
  endfunction

  // Port index an offset above another, modulo the port count
  function automatic logic [PORT_W-1:0] port_plus(input logic [PORT_W-1:0] index,
                                                  input logic [PORT_W-1:0] offset,
                                                  input int unsigned num_ports);
    logic [PORT_W:0] sum;
    sum = {1'b0, index} + {1'b0, offset};
    if (32'(sum) >= num_ports) begin
      sum = sum - (PORT_W + 1)'(num_ports);
    end
    return sum[PORT_W-1:0];
  endfunction

  // Cell header, bits of beat 0
  typedef enum logic {
    CELL_UNICAST   = 1'b0,
    CELL_MULTICAST = 1'b1
  } cell_type_e;

  typedef struct packed {
    logic [31:0] crc;          // bytes 12 to 15
    logic [31:0] user_low;     // bytes 8 to 11
    logic [31:0] dest_map;     // bytes 4 to 7, multicast destinations
    logic [15:0] user_high;    // bytes 2 and 3
    logic [7:0]  dest_port;    // byte 1, unicast destination
    logic [4:0]  reserved;     // byte 0 bits 7:3
    logic [CLASS_W-1:0] cls;   // byte 0 bits 2:1
    cell_type_e  cell_type;    // byte 0 bit 0
  } cell_hdr_t;

  // Issued transfer, one per input and slot
  typedef struct packed {
    logic               matched;
    logic [PORT_W-1:0]  output_port;
    logic [CLASS_W-1:0] cls;
    logic [1:0]         count;
    logic               head_bank;
    logic [1:0]         plane;      // plane of the first cell in bit 0, of the second in bit 1
  } xfer_t;

  // Slot timer as one unit sees it
  typedef struct packed {
    logic               issue;
    logic [PORT_W-1:0]  slot_diag;
    logic [SLOT_W-1:0]  slot;
    logic [PHASE_W-1:0] phase;
  } slot_time_t;

  // Crossbar plane beat with its sideband, including the egress bank of its cell
  typedef struct packed {
    logic                 valid;
    logic                 sop;
    logic                 first;
    logic                 poison;
    logic                 bank;
    logic [CLASS_W-1:0]   cls;
    logic [MAX_PORTS-1:0] dest;
    logic [BEAT_W-1:0]    data;
  } plane_beat_t;

  // Plane beat as seen by one egress port
  typedef struct packed {
    logic               valid;
    logic               sop;
    logic               first;
    logic               poison;
    logic               bank;
    logic [CLASS_W-1:0] cls;
    logic [BEAT_W-1:0]  data;
  } egress_beat_t;

  // Enqueue notice from an input buffer to the request builder
  typedef struct packed {
    logic               valid;
    logic               mcast;
    logic [PORT_W-1:0]  output_port;
    logic [CLASS_W-1:0] cls;
    logic               bank;
  } enq_notice_t;

  // Stamp of a unicast queue's new head cell, sent by the input buffer after a pop
  typedef struct packed {
    logic               valid;
    logic [PORT_W-1:0]  output_port;
    logic [CLASS_W-1:0] cls;
    logic [AGE_W-1:0]   stamp;
  } head_stamp_t;

  // One of the oldest linked cells of a multicast queue
  typedef struct packed {
    logic                 valid;
    logic                 bank;
    logic [MAX_PORTS-1:0] dest;
  } mcast_cell_t;

  // Issued multicast transfer, one per input and slot
  typedef struct packed {
    logic                 valid;
    logic [CLASS_W-1:0]   cls;
    logic                 head_bank;
    logic                 plane;
    logic                 last;
    logic [MAX_PORTS-1:0] grant;
    logic [MAX_PORTS-1:0] dest;
  } mcast_xfer_t;

  // Ingress drop events for the statistics block
  typedef enum logic [2:0] {
    DROP_CRC     = 3'd0,
    DROP_DEST    = 3'd1,
    DROP_FRAMING = 3'd2,
    DROP_ADMIT   = 3'd3,
    DROP_FLUSH   = 3'd4
  } drop_kind_e;

  typedef struct packed {
    logic               valid;
    drop_kind_e         kind;
    logic [CLASS_W-1:0] cls;
  } drop_event_t;

  // Copies that the disabled outputs removed from a multicast cell entering the input buffer
  typedef struct packed {
    logic               valid;
    logic [CLASS_W-1:0] cls;
    logic [PORT_W-1:0]  count;
  } copy_drop_t;

  // Credit return from an egress port
  typedef struct packed {
    logic               valid;
    logic               bank;
    logic [CLASS_W-1:0] cls;
  } credit_ret_t;

  // Credits of a cancelled transfer, one record per input bank
  typedef struct packed {
    logic                 valid;
    logic [CLASS_W-1:0]   cls;
    logic [MAX_PORTS-1:0] dest;
  } credit_cancel_t;

  // Cells held by an input or an output when its flush resets it, per class
  typedef struct packed {
    logic                            valid;
    logic [NUM_CLASSES-1:0][OCC_W-1:0] count;
  } flush_count_t;

  // Protected memories, as the error log names them
  typedef enum logic [2:0] {
    MEM_CELL        = 3'd0,
    MEM_LINK        = 3'd1,
    MEM_FREE        = 3'd2,
    MEM_FANOUT      = 3'd3,
    MEM_EGRESS_CELL = 3'd4,
    MEM_EGRESS_LINK = 3'd5,
    MEM_EGRESS_FREE = 3'd6,
    MEM_FENCED_PLANE = 3'd7
  } ecc_mem_e;

  // Errors found by one unit in one cycle: counts for the statistics and
  // the interrupt status, and the first error for the log
  typedef struct packed {
    logic [ECC_COUNT_W-1:0]    corrected;
    logic [ECC_COUNT_W-1:0]    uncorrectable;
    logic                      log_valid;
    logic                      log_more;
    ecc_mem_e                  log_mem;
    logic                      log_uncorrectable;
    logic                      log_bank;
    logic [ECC_ADDR_W-1:0]     log_addr;
    logic [ECC_SYNDROME_W-1:0] log_syndrome;
  } ecc_report_t;

  // Active configuration, copied from the shadow set at a slot boundary
  typedef struct packed {
    logic [2:0]                                thresh_count;
    logic [MAX_THRESH-1:0][OCC_W-1:0]          thresh;
    logic [CAP_W-1:0]                          band_cap;
    logic [CAP_W-1:0]                          total_cap;
    logic [NUM_CLASSES-1:0][3:0]               admit_shift;
    logic [NUM_CLASSES-1:0][CREDIT_W-1:0]      credit_reserve;
    logic [OCC_W-1:0]                          xoff_level;
    logic [OCC_W-1:0]                          xon_level;
    logic [AGE_W-1:0]                          age_limit;
    logic [NUM_CLASSES-1:0]                    strict;
    logic [NUM_CLASSES-1:0][QUANTUM_W-1:0]     quantum;
    plane_fence_e                              plane_fence;
    weight_e                                   weight;
    logic [MAX_THRESH-1:0][AGE_W-1:0]          wait_thresh;
  } cfg_t;

  // Per-port ingress drop counters
  typedef struct packed {
    logic [COUNT_W-1:0]                        disabled;
    logic [COUNT_W-1:0]                        flush;
    logic [COUNT_W-1:0]                        crc;
    logic [COUNT_W-1:0]                        dest;
    logic [COUNT_W-1:0]                        framing;
    logic [NUM_CLASSES-1:0][COUNT_W-1:0]       admit;
  } drop_count_t;

  // ID register fields
  localparam int unsigned ID_IDENTIFIER_W = 16;
  localparam int unsigned ID_VERSION_W = 8;

  typedef struct packed {
    logic [ID_IDENTIFIER_W-1:0] identifier;
    logic [ID_VERSION_W-1:0]    major;
    logic [ID_VERSION_W-1:0]    minor;
  } id_reg_t;

  // Reset values of the configuration
  localparam cfg_t CFG_RESET = '{
    thresh_count:   3'd2,
    thresh:         {11'd8, 11'd4, 11'd2, 11'd1},
    band_cap:       4'd4,
    total_cap:      4'd8,
    admit_shift:    {4'd3, 4'd3, 4'd3, 4'd3},
    credit_reserve: {7'd8, 7'd8, 7'd8, 7'd8},
    xoff_level:     11'd512,
    xon_level:      11'd384,
    age_limit:      10'd64,
    strict:         4'b1111,
    quantum:        {8'd1, 8'd1, 8'd1, 8'd1},
    plane_fence:    FENCE_NONE,
    weight:         WEIGHT_OCCUPANCY,
    wait_thresh:    {10'd48, 10'd16, 10'd4, 10'd0}
  };

  // SECDED check bits for a data width: Hamming bits plus overall parity
  function automatic int unsigned secded_check_bits(input int unsigned data_w);
    int unsigned hamming_w;
    hamming_w = 1;
    while ((1 << hamming_w) < data_w + hamming_w + 1) begin
      hamming_w++;
    end
    return hamming_w + 1;
  endfunction

  // Data bits covered by Hamming bit check_bit. Data bit k takes the k-th
  // column, from 3 up, that is not a power of two.
  function automatic logic [ROW_W-1:0] secded_cover(input int unsigned data_w,
                                                    input int unsigned check_bit);
    logic [ROW_W-1:0] mask;
    int unsigned column;
    mask   = '0;
    column = 2;
    for (int unsigned k = 0; k < data_w; k++) begin
      column++;
      while ((column & (column - 1)) == 0) begin
        column++;
      end
      mask[k] = ((column >> check_bit) & 1) != 0;
    end
    return mask;
  endfunction

  // Stored width of a memory word, with or without SECDED
  function automatic int unsigned ecc_code_width(input int unsigned data_w, input bit ecc_en);
    return ecc_en ? data_w + secded_check_bits(data_w) : data_w;
  endfunction

  // CRC-32 (IEEE 802.3, reflected) over the first 12 header bytes
  function automatic logic [31:0] crc32_hdr(input logic [95:0] data);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int bit_index = 0; bit_index < 96; bit_index++) begin
      if (crc[0] ^ data[bit_index]) begin
        crc = (crc >> 1) ^ 32'hEDB8_8320;
      end else begin
        crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

endpackage
