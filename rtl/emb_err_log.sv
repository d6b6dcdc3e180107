// Interrupts and error log

`include "emb_assert.svh"

module emb_err_log
  import emb_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter bit ECC_EN = 1'b1,
    parameter int unsigned INDEX_W = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Register reads and writes, index 0 being IRQ_STATUS
    input  logic [INDEX_W-1:0] index_i,
    output logic [       31:0] rdata_o,
    output logic               writable_o,
    input  logic               write_i,
    input  logic [INDEX_W-1:0] write_index_i,
    input  logic [       31:0] wdata_i,
    input  logic [       31:0] wmask_i,

    // Error sources
    input ecc_report_t [NUM_PORTS-1:0] in_data_report_i,
    input ecc_report_t [NUM_PORTS-1:0] in_queue_report_i,
    input ecc_report_t [NUM_PORTS-1:0] out_data_report_i,
    input ecc_report_t [NUM_PORTS-1:0] out_queue_report_i,
    input logic        [NUM_PORTS-1:0] flush_start_i,
    input logic        [NUM_PORTS-1:0] out_flush_start_i,
    input drop_event_t [NUM_PORTS-1:0] drop_event_i,

    // Beats discarded on a plane not in use, in their arrival cycle
    input logic [NUM_PORTS-1:0][NUM_PLANES-1:0] fenced_beat_i,

    // Edges that set PLANE_STATUS.DRAINED and the second drained bit of a port
    input logic plane_drained_i,
    input logic port_drained_i,

    output logic irq_o,
    output logic irq_fatal_o
);

  localparam int unsigned DATA_W = 32;

  // Registers in address order
  typedef enum logic [INDEX_W-1:0] {
    REG_IRQ_STATUS    = INDEX_W'(0),
    REG_IRQ_ENABLE    = INDEX_W'(1),
    REG_FLUSH_PORTS   = INDEX_W'(2),
    REG_ERR_LOG       = INDEX_W'(3),
    REG_ERR_ADDR      = INDEX_W'(4),
    REG_ERR_SYNDROME  = INDEX_W'(5),
    REG_FLUSH_OUTPUTS = INDEX_W'(6)
  } err_reg_e;

  // ERR_LOG fields
  localparam int unsigned LOG_VALID_BIT = 0;
  localparam int unsigned LOG_OVERFLOW_BIT = 1;
  localparam int unsigned LOG_UNCORRECTABLE_BIT = 2;
  localparam int unsigned LOG_MEM_LSB = 4;
  localparam int unsigned LOG_PORT_LSB = 8;
  localparam int unsigned LOG_BANK_BIT = 16;

  // Error reports are gathered and registered in groups of four ports
  localparam int unsigned GROUP_PORTS = 4;
  localparam int unsigned GROUPS = (NUM_PORTS + GROUP_PORTS - 1) / GROUP_PORTS;
  localparam int unsigned GROUPED_PORTS = GROUPS * GROUP_PORTS;

  // Reports of one port
  localparam int unsigned REPORT_IN_DATA = 0;
  localparam int unsigned REPORT_IN_QUEUE = 1;
  localparam int unsigned REPORT_OUT_DATA = 2;
  localparam int unsigned REPORT_OUT_QUEUE = 3;
  localparam int unsigned REPORT_FENCED = 4;
  localparam int unsigned REPORTS = 5;

  // Candidates of one pick: the reports of a group, or the groups
  localparam int unsigned CANDIDATES = GROUP_PORTS * REPORTS;
  localparam int unsigned MEMORIES = 1 << $bits(ecc_mem_e);

  // One logged error
  typedef struct packed {
    logic                      uncorrectable;
    ecc_mem_e                  mem;
    logic [PORT_W-1:0]         port;
    logic                      bank;
    logic [ECC_ADDR_W-1:0]     addr;
    logic [ECC_SYNDROME_W-1:0] syndrome;
  } err_entry_t;

  // The error picked from several in one cycle
  typedef struct packed {
    logic       found;
    logic       more;
    err_entry_t entry;
  } err_pick_t;

  // Errors and interrupt events of one group of ports
  typedef struct packed {
    err_pick_t        pick;
    logic [IRQ_W-1:0] events;
  } err_group_t;

  // Pick the error with the lowest memory number, then the lowest candidate. Candidates are
  // in port order and no port has two reports of one memory.
  function automatic err_pick_t pick_error(logic [CANDIDATES-1:0] valid,
                                           logic [CANDIDATES-1:0] more,
                                           err_entry_t [CANDIDATES-1:0] entries);
    logic [MEMORIES-1:0] mem_hit;
    ecc_mem_e lowest;
    err_pick_t result;
    mem_hit = '0;
    for (int unsigned index = 0; index < CANDIDATES; index++) begin
      if (valid[index]) begin
        mem_hit[entries[index].mem] = 1'b1;
      end
    end
    lowest = ecc_mem_e'(0);
    for (int memory = MEMORIES - 1; memory >= 0; memory--) begin
      if (mem_hit[memory]) begin
        lowest = ecc_mem_e'(memory);
      end
    end
    result = '0;
    result.more = ((valid & (valid - 1'b1)) != '0) || ((valid & more) != '0);
    for (int unsigned index = 0; index < CANDIDATES; index++) begin
      if (valid[index] && (entries[index].mem == lowest) && !result.found) begin
        result.found = 1'b1;
        result.entry = entries[index];
      end
    end
    return result;
  endfunction

  // Log a discarded beat like a memory error of its output, plane 0 ahead of plane 1
  function automatic ecc_report_t fenced_report(logic [NUM_PLANES-1:0] fenced);
    ecc_report_t result;
    result = '0;
    result.log_valid = |fenced;
    result.log_more = &fenced;
    result.log_mem = MEM_FENCED_PLANE;
    result.log_bank = !fenced[0];
    return result;
  endfunction

  // Clear the flushed bits written with 1, a flush starting in the same cycle winning over the clear
  function automatic logic [NUM_PORTS-1:0] flush_w1c(logic [NUM_PORTS-1:0] flushed, logic write,
                                                     logic [NUM_PORTS-1:0] written,
                                                     logic [NUM_PORTS-1:0] started);
    logic [NUM_PORTS-1:0] clear;
    clear = write ? written : '0;
    return (flushed & ~clear) | started;
  endfunction

  // The pick over groups reuses the pick of one group
  if (GROUPS > CANDIDATES) begin : g_bad_groups
    $fatal(1, "emb_err_log: %0d groups do not fit one pick", GROUPS);
  end

  logic        [        IRQ_W-1:0]              status_d;
  logic        [        IRQ_W-1:0]              status_q;
  logic        [        IRQ_W-1:0]              status_clear;
  logic        [        IRQ_W-1:0]              enable_d;
  logic        [        IRQ_W-1:0]              enable_q;
  logic        [    NUM_PORTS-1:0]              flush_ports_d;
  logic        [    NUM_PORTS-1:0]              flush_ports_q;
  logic        [    NUM_PORTS-1:0]              flush_start_q;
  logic        [    NUM_PORTS-1:0]              flush_outputs_d;
  logic        [    NUM_PORTS-1:0]              flush_outputs_q;
  logic        [    NUM_PORTS-1:0]              flush_written;
  logic        [    NUM_PORTS-1:0]              output_flush_start_q;
  logic                                         write_flush_outputs;
  logic                                         write_status;
  logic                                         write_enable;
  logic                                         write_flush_ports;
  ecc_report_t [GROUPED_PORTS-1:0][REPORTS-1:0] report;
  logic        [GROUPED_PORTS-1:0]              ingress_drop;
  logic        [GROUPED_PORTS-1:0]              flush_start;
  logic        [GROUPED_PORTS-1:0]              output_flush_start;
  logic        [GROUPED_PORTS-1:0]              fenced_beat;
  err_group_t  [       GROUPS-1:0]              group_d;
  err_group_t  [       GROUPS-1:0]              group_q;
  err_pick_t                                    found;
  logic        [        IRQ_W-1:0]              irq_events;
  logic                                         log_clear;
  logic                                         log_valid_d;
  logic                                         log_valid_q;
  logic                                         log_overflow_d;
  logic                                         log_overflow_q;
  err_entry_t                                   log_entry_d;
  err_entry_t                                   log_entry_q;
  logic        [       DATA_W-1:0]              log_word;
  logic                                         irq_q;
  logic                                         irq_fatal_q;
  logic                                         unused_bits;

  // Pad the error inputs to whole groups, tied off without SECDED
  for (genvar port = 0; port < GROUPED_PORTS; port++) begin : g_error_pad
    if (port < NUM_PORTS) begin : g_present
      assign report[port][REPORT_IN_DATA] = ECC_EN ? in_data_report_i[port] : '0;
      assign report[port][REPORT_IN_QUEUE] = ECC_EN ? in_queue_report_i[port] : '0;
      assign report[port][REPORT_OUT_DATA] = ECC_EN ? out_data_report_i[port] : '0;
      assign report[port][REPORT_OUT_QUEUE] = ECC_EN ? out_queue_report_i[port] : '0;
      assign report[port][REPORT_FENCED] = ECC_EN ? fenced_report(fenced_beat_i[port]) : '0;
      assign fenced_beat[port] = |fenced_beat_i[port];
      assign flush_start[port] = ECC_EN && flush_start_i[port];
      assign output_flush_start[port] = ECC_EN && out_flush_start_i[port];
      assign ingress_drop[port] = drop_event_i[port].valid
          && (drop_event_i[port].kind inside {DROP_CRC, DROP_DEST, DROP_FRAMING, DROP_ADMIT});
    end else begin : g_absent
      assign report[port] = '0;
      assign flush_start[port] = 1'b0;
      assign output_flush_start[port] = 1'b0;
      assign fenced_beat[port] = 1'b0;
      assign ingress_drop[port] = 1'b0;
    end
  end

  // Gather the first error and the interrupt events of each group
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic       [ CANDIDATES-1:0] valid;
    logic       [ CANDIDATES-1:0] more;
    err_entry_t [ CANDIDATES-1:0] entries;
    err_pick_t                    picked;
    logic       [GROUP_PORTS-1:0] corrected;
    logic       [GROUP_PORTS-1:0] poisoned;
    logic       [GROUP_PORTS-1:0] egress_uncorrectable;
    logic       [      IRQ_W-1:0] events;

    for (genvar local_port = 0; local_port < GROUP_PORTS; local_port++) begin : g_port
      localparam int unsigned PORT = group * GROUP_PORTS + local_port;

      for (genvar kind = 0; kind < REPORTS; kind++) begin : g_report
        localparam int unsigned INDEX = local_port * REPORTS + kind;

        assign valid[INDEX] = report[PORT][kind].log_valid;
        assign more[INDEX] = report[PORT][kind].log_more;
        assign entries[INDEX] = '{
                uncorrectable: report[PORT][kind].log_uncorrectable,
                mem: report[PORT][kind].log_mem,
                port: PORT_W'(PORT),
                bank: report[PORT][kind].log_bank,
                addr: report[PORT][kind].log_addr,
                syndrome: report[PORT][kind].log_syndrome
            };
      end

      assign corrected[local_port] = (report[PORT][REPORT_IN_DATA].corrected != '0)
          || (report[PORT][REPORT_IN_QUEUE].corrected != '0)
          || (report[PORT][REPORT_OUT_DATA].corrected != '0)
          || (report[PORT][REPORT_OUT_QUEUE].corrected != '0);
      assign poisoned[local_port] = (report[PORT][REPORT_IN_DATA].uncorrectable != '0);
      assign egress_uncorrectable[local_port] = (report[PORT][REPORT_OUT_DATA].uncorrectable != '0);
    end

    assign picked = pick_error(valid, more, entries);

    assign events[IRQ_CORRECTED] = |corrected;
    assign events[IRQ_POISONED] = |poisoned;
    assign events[IRQ_EGRESS_UNCORRECTABLE] = |egress_uncorrectable;
    assign events[IRQ_INGRESS_DROP] = |ingress_drop[group*GROUP_PORTS+:GROUP_PORTS];
    assign events[IRQ_FLUSH] = |flush_start[group*GROUP_PORTS+:GROUP_PORTS];
    assign events[IRQ_OUTPUT_FLUSH] = |output_flush_start[group*GROUP_PORTS+:GROUP_PORTS];
    assign events[IRQ_PLANE_DRAINED] = 1'b0;
    assign events[IRQ_PORT_DRAINED] = 1'b0;
    assign events[IRQ_FENCED_BEAT] = |fenced_beat[group*GROUP_PORTS+:GROUP_PORTS];

    assign group_d[group] = '{pick: picked, events: events};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
      flush_start_q <= '0;
      output_flush_start_q <= '0;
    end else begin
      group_q <= group_d;
      flush_start_q <= flush_start[NUM_PORTS-1:0];
      output_flush_start_q <= output_flush_start[NUM_PORTS-1:0];
    end
  end

  // Pick the first error over the groups and merge their events. The drained events skip the
  // group register, because their status bits must rise at the same edge as the drained bits.
  always_comb begin
    logic       [CANDIDATES-1:0] valid;
    logic       [CANDIDATES-1:0] more;
    err_entry_t [CANDIDATES-1:0] entries;
    valid = '0;
    more = '0;
    entries = '0;
    irq_events = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      valid[group] = group_q[group].pick.found;
      more[group] = group_q[group].pick.more;
      entries[group] = group_q[group].pick.entry;
      irq_events |= group_q[group].events;
    end
    irq_events[IRQ_PLANE_DRAINED] = plane_drained_i;
    irq_events[IRQ_PORT_DRAINED] = port_drained_i;
    found = pick_error(valid, more, entries);
  end

  // Decode the register writes
  assign write_status = write_i && (write_index_i == REG_IRQ_STATUS);
  assign write_enable = write_i && (write_index_i == REG_IRQ_ENABLE);
  assign write_flush_ports = write_i && (write_index_i == REG_FLUSH_PORTS);
  assign write_flush_outputs = write_i && (write_index_i == REG_FLUSH_OUTPUTS);

  // A clear also drops the errors in the gathering register, because they were found in the
  // cycle before the clear. Errors found in the clear cycle reach the log one cycle later.
  assign log_clear = ECC_EN && write_i && (write_index_i == REG_ERR_LOG)
      && wmask_i[LOG_VALID_BIT] && wdata_i[LOG_VALID_BIT];

  // Update the status, an event winning over a clear
  assign status_clear = write_status ? (wdata_i[IRQ_W-1:0] & wmask_i[IRQ_W-1:0]) : '0;
  assign status_d = (status_q & ~status_clear) | irq_events;

  // Update the flushed inputs and outputs
  assign flush_written = wdata_i[NUM_PORTS-1:0] & wmask_i[NUM_PORTS-1:0];
  assign flush_ports_d = flush_w1c(flush_ports_q, write_flush_ports, flush_written, flush_start_q);
  assign flush_outputs_d = flush_w1c(
      flush_outputs_q, write_flush_outputs, flush_written, output_flush_start_q
  );

  assign enable_d = write_enable
      ? ((enable_q & ~wmask_i[IRQ_W-1:0]) | (wdata_i[IRQ_W-1:0] & wmask_i[IRQ_W-1:0]))
      : enable_q;

  // Keep the first error until cleared
  always_comb begin
    log_valid_d = log_valid_q;
    log_overflow_d = log_overflow_q;
    log_entry_d = log_entry_q;
    if (log_clear) begin
      log_valid_d = 1'b0;
      log_overflow_d = 1'b0;
      log_entry_d = '0;
    end else if (found.found) begin
      if (log_valid_q) begin
        log_overflow_d = 1'b1;
      end else begin
        log_valid_d = 1'b1;
        log_overflow_d = found.more;
        log_entry_d = found.entry;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      enable_q <= IRQ_ENABLE_RESET;
      flush_ports_q <= '0;
      flush_outputs_q <= '0;
      log_valid_q <= 1'b0;
      log_overflow_q <= 1'b0;
      log_entry_q <= '0;
      irq_q <= 1'b0;
      irq_fatal_q <= 1'b0;
    end else begin
      status_q <= status_d;
      enable_q <= enable_d;
      flush_ports_q <= flush_ports_d;
      flush_outputs_q <= flush_outputs_d;
      log_valid_q <= log_valid_d;
      log_overflow_q <= log_overflow_d;
      log_entry_q <= log_entry_d;
      irq_q <= |(status_q & enable_q & ~IRQ_FATAL_MASK);
      irq_fatal_q <= |(status_q & enable_q & IRQ_FATAL_MASK);
    end
  end

  assign irq_o = irq_q;
  assign irq_fatal_o = irq_fatal_q;

  // Read value and write access
  always_comb begin
    log_word = '0;
    log_word[LOG_VALID_BIT] = log_valid_q;
    log_word[LOG_OVERFLOW_BIT] = log_overflow_q;
    log_word[LOG_UNCORRECTABLE_BIT] = log_entry_q.uncorrectable;
    log_word[LOG_MEM_LSB+:$bits(ecc_mem_e)] = log_entry_q.mem;
    log_word[LOG_PORT_LSB+:PORT_W] = log_entry_q.port;
    log_word[LOG_BANK_BIT] = log_entry_q.bank;
  end

  always_comb begin
    rdata_o = '0;
    writable_o = 1'b0;
    case (index_i)
      REG_IRQ_STATUS: begin
        rdata_o = DATA_W'(status_q);
        writable_o = 1'b1;
      end
      REG_IRQ_ENABLE: begin
        rdata_o = DATA_W'(enable_q);
        writable_o = 1'b1;
      end
      REG_FLUSH_PORTS: begin
        rdata_o = DATA_W'(flush_ports_q);
        writable_o = 1'b1;
      end
      REG_ERR_LOG: begin
        rdata_o = log_word;
        writable_o = 1'b1;
      end
      REG_ERR_ADDR: rdata_o = DATA_W'(log_entry_q.addr);
      REG_ERR_SYNDROME: rdata_o = DATA_W'(log_entry_q.syndrome);
      REG_FLUSH_OUTPUTS: begin
        rdata_o = DATA_W'(flush_outputs_q);
        writable_o = 1'b1;
      end
      default: rdata_o = '0;
    endcase
  end

  // Queue memory errors show only through the flushes
  always_comb begin
    unused_bits = ^{wdata_i, wmask_i};
    for (int unsigned port = 0; port < GROUPED_PORTS; port++) begin
      unused_bits ^= ^report[port][REPORT_IN_QUEUE].uncorrectable;
      unused_bits ^= ^report[port][REPORT_OUT_QUEUE].uncorrectable;
    end
  end

  // Status bits are sticky, and leave only through a write of 1
  `EMB_ASSERT(a_status_sticky, !write_status |=> &(status_q | ~$past(status_q)))
  `EMB_ASSERT(a_flush_ports_sticky, !write_flush_ports |=> &(flush_ports_q | ~$past(flush_ports_q)))
  `EMB_ASSERT(a_flush_outputs_sticky, !write_flush_outputs |=> &(flush_outputs_q | ~$past
                                      (flush_outputs_q)))
  `EMB_ASSERT(a_flush_port_with_status, |flush_start_q |=> status_q[IRQ_FLUSH])
  `EMB_ASSERT(a_flush_output_with_status, |output_flush_start_q |=> status_q[IRQ_OUTPUT_FLUSH])

  // Plane events reach the status, a discarded beat also the log unless cleared meanwhile
  `EMB_ASSERT(a_drained_with_status, plane_drained_i |=> status_q[IRQ_PLANE_DRAINED])
  `EMB_ASSERT(a_port_drained_with_status, port_drained_i |=> status_q[IRQ_PORT_DRAINED])
  `EMB_ASSERT(a_fenced_with_status, |fenced_beat_i |-> ##2 status_q[IRQ_FENCED_BEAT])
  if (ECC_EN) begin : g_fenced_log_check
    `EMB_ASSERT(a_fenced_logged, (|fenced_beat_i) ##1 !log_clear |=> log_valid_q)
  end

  // Interrupt lines follow the enabled status one cycle later
  `EMB_ASSERT(a_irq_follows, irq_o == $past(|(status_q & enable_q & ~IRQ_FATAL_MASK)))
  `EMB_ASSERT(a_irq_fatal_follows, irq_fatal_o == $past(|(status_q & enable_q & IRQ_FATAL_MASK)))

  // The log keeps its first error until cleared, and exists only with SECDED
  `EMB_ASSERT(a_log_kept, log_valid_q && !log_clear |=> log_valid_q && $stable(log_entry_q))
  `EMB_ASSERT(a_overflow_with_log, log_overflow_q |-> log_valid_q)
  `EMB_ASSERT(a_log_needs_ecc, ECC_EN || !(log_valid_q || (|flush_ports_q) || (|flush_outputs_q)))

  // Only the writable registers are written
  `EMB_ASSERT(a_write_writable,
              write_i |-> (write_index_i <= REG_ERR_LOG) || (write_index_i == REG_FLUSH_OUTPUTS))

endmodule
