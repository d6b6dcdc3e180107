// VOQ bank free list

`include "emb_assert.svh"

module emb_voq_free_list
  import emb_pkg::*;
#(
    parameter int unsigned BANK_CELLS = 512,
    parameter bit ECC_EN = 1'b1,
    localparam int unsigned CELL_W = $clog2(BANK_CELLS),
    localparam int unsigned FREE_W = $clog2(BANK_CELLS + 1),
    localparam int unsigned CHECK_W = secded_check_bits(CELL_W)
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    output logic [FREE_W-1:0] free_count_o,
    output logic [CELL_W-1:0] offer_addr_o,
    input  logic              take_i,

    // Cells coming back
    input logic              release_i,
    input logic [CELL_W-1:0] release_addr_i,
    input logic              read_free_i,
    input logic [CELL_W-1:0] read_free_addr_i,

    // Back to the reset state at the end of the cycle
    input logic flush_reset_i,

    // Check of the word fetched in the cycle before
    output logic               check_corrected_o,
    output logic               check_uncorrectable_o,
    output logic [ CELL_W-1:0] check_addr_o,
    output logic [CHECK_W-1:0] check_syndrome_o
);

  localparam int unsigned CODE_W = ecc_code_width(CELL_W, ECC_EN);

  if ((BANK_CELLS & (BANK_CELLS - 1)) != 0 || BANK_CELLS < 2) begin : g_bad_size
    $fatal(1, "emb_voq_free_list: BANK_CELLS must be a power of two");
  end

  logic [FREE_W-1:0] free_q;
  logic [FREE_W-1:0] free_d;
  logic [FREE_W-1:0] fill_q;
  logic [FREE_W-1:0] fill_d;
  logic              fill_avail;
  logic              skid_valid_q;
  logic              skid_valid_d;
  logic [CELL_W-1:0] skid_q;
  logic [CELL_W-1:0] skid_d;
  logic [CELL_W-1:0] write_ptr_q;
  logic [CELL_W-1:0] write_ptr_d;
  logic [CELL_W-1:0] read_ptr_q;
  logic [CELL_W-1:0] read_ptr_d;
  logic [FREE_W-1:0] stored_q;
  logic [FREE_W-1:0] stored_d;
  logic              forward_valid_q;
  logic              forward_valid_d;
  logic [CELL_W-1:0] forward_q;
  logic [CELL_W-1:0] forward_d;
  logic [CODE_W-1:0] ram_rdata;
  logic [CELL_W-1:0] stored_head;
  logic              take_fill;
  logic              take_skid;
  logic              take_stored;
  logic              skid_hold;
  logic              ram_we;
  logic [CELL_W-1:0] ram_wdata;
  logic [CODE_W-1:0] ram_wcode;
  logic [CODE_W-1:0] skid_code;
  logic [CODE_W-1:0] read_free_code;
  logic [CODE_W-1:0] release_code;
  logic              write_if_idle;

  // RAM pins, each a register loaded a cycle ahead
  logic              ram_we_q;
  logic [CELL_W-1:0] ram_waddr_q;
  logic [CODE_W-1:0] ram_wcode_q;
  logic              ram_re_d;
  logic              ram_re_q;
  logic [CELL_W-1:0] ram_raddr_q;
  logic              bypass_d;
  logic              bypass_q;
  logic [CODE_W-1:0] bypass_code_q;
  logic [CODE_W-1:0] fetch_code;

  // Fetched head, checked into a register ahead of its allocation
  logic              fetch_q;
  logic              fetch_used_q;
  logic [CELL_W-1:0] fetch_addr_q;
  logic [CELL_W-1:0] fetch_data;
  logic [CELL_W-1:0] head_q;

  // Offer the fill counter first, then the skid cell, then the stored list
  assign fill_avail  = (fill_q != FREE_W'(BANK_CELLS));
  assign take_fill   = take_i && fill_avail;
  assign take_skid   = take_i && !fill_avail && skid_valid_q;
  assign take_stored = take_i && !fill_avail && !skid_valid_q;
  assign stored_head = forward_valid_q ? forward_q : head_q;

  always_comb begin
    if (fill_avail) begin
      offer_addr_o = fill_q[CELL_W-1:0];
    end else if (skid_valid_q) begin
      offer_addr_o = skid_q;
    end else begin
      offer_addr_o = stored_head;
    end
  end

  assign free_count_o = free_q;

  // Store one returned cell per cycle and hold a second one in the skid
  // register. Releases and read frees each come at most every other cycle, so
  // the skid drains in the cycle after it fills.
  assign skid_hold = skid_valid_q && !take_skid;

  always_comb begin
    ram_we = 1'b1;
    ram_wdata = skid_q;
    ram_wcode = skid_code;
    skid_valid_d = 1'b0;
    skid_d = skid_q;
    if (skid_hold) begin
      if (read_free_i) begin
        skid_valid_d = 1'b1;
        skid_d = read_free_addr_i;
      end else if (release_i) begin
        skid_valid_d = 1'b1;
        skid_d = release_addr_i;
      end
    end else if (read_free_i) begin
      ram_wdata = read_free_addr_i;
      ram_wcode = read_free_code;
      if (release_i) begin
        skid_valid_d = 1'b1;
        skid_d = release_addr_i;
      end
    end else if (release_i) begin
      ram_wdata = release_addr_i;
      ram_wcode = release_code;
    end else begin
      ram_we = 1'b0;
    end
  end

  // Advance pointers and counts
  always_comb begin
    fill_d = fill_q + FREE_W'(take_fill);
    write_ptr_d = write_ptr_q + CELL_W'(ram_we);
    read_ptr_d = read_ptr_q + CELL_W'(take_stored);
    stored_d = stored_q + FREE_W'(ram_we) - FREE_W'(take_stored);
    free_d = free_q - FREE_W'(take_i) + FREE_W'(release_i) + FREE_W'(read_free_i);
  end

  // Forward a write that lands on the next read address. The RAM word after
  // the head is used only when the head is taken, so the forwarded cell is
  // held until then.
  always_comb begin
    forward_d = forward_q;
    forward_valid_d = forward_valid_q && !take_stored;
    if (ram_we && (write_ptr_q == read_ptr_d)) begin
      forward_valid_d = 1'b1;
      forward_d = ram_wdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= FREE_W'(BANK_CELLS);
      fill_q <= '0;
      skid_valid_q <= 1'b0;
      skid_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      forward_valid_q <= 1'b0;
      forward_q <= '0;
    end else if (flush_reset_i) begin
      free_q <= FREE_W'(BANK_CELLS);
      fill_q <= '0;
      skid_valid_q <= 1'b0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      forward_valid_q <= 1'b0;
    end else begin
      free_q <= free_d;
      fill_q <= fill_d;
      skid_valid_q <= skid_valid_d;
      skid_q <= skid_d;
      write_ptr_q <= write_ptr_d;
      read_ptr_q <= read_ptr_d;
      stored_q <= stored_d;
      forward_valid_q <= forward_valid_d;
      forward_q <= forward_d;
    end
  end

  // A fetch whose word is replaced by a forward, or that runs past the
  // stored cells, returns nothing that is used
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q <= 1'b0;
      fetch_used_q <= 1'b0;
      fetch_addr_q <= '0;
    end else if (flush_reset_i) begin
      fetch_q <= 1'b0;
      fetch_used_q <= 1'b0;
    end else begin
      fetch_q <= take_stored;
      fetch_used_q <= take_stored && !forward_valid_d && (stored_d != '0);
      if (take_stored) begin
        fetch_addr_q <= read_ptr_d;
      end
    end
  end

  // Hold the checked head for the next allocation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (fetch_q) begin
      head_q <= fetch_data;
    end
  end

  // Write each stored cell from registers in the cycle after it is stored,
  // because the write select waits for the allocation take. A flush drops the
  // write of its own cycle, since the list restarts empty.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_we_q <= 1'b0;
      ram_waddr_q <= '0;
      ram_wcode_q <= '0;
    end else begin
      ram_we_q <= ram_we && !flush_reset_i;
      ram_waddr_q <= write_ptr_q;
      ram_wcode_q <= ram_wcode;
    end
  end

  // Read the word after the head in every cycle that can take it, before the
  // take is known. No take follows a take, and only a list of two or more
  // words returns a word that is used, so the read waits for no take.
  assign write_if_idle = skid_valid_q || read_free_i || release_i;
  assign ram_re_d = !take_i && !fill_avail &&
      ((stored_q > FREE_W'(1)) || ((stored_q == FREE_W'(1)) && write_if_idle));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_re_q <= 1'b0;
      ram_raddr_q <= CELL_W'(1);
    end else if (flush_reset_i) begin
      ram_re_q <= 1'b0;
      ram_raddr_q <= CELL_W'(1);
    end else begin
      ram_re_q <= ram_re_d;
      ram_raddr_q <= read_ptr_q + 1'b1;
    end
  end

  // Bypass a read of the word still in the write register, which the RAM
  // would return old
  assign bypass_d = ram_re_q && ram_we_q && (ram_raddr_q == ram_waddr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
      bypass_code_q <= '0;
    end else if (flush_reset_i) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= bypass_d;
      if (bypass_d) begin
        bypass_code_q <= ram_wcode_q;
      end
    end
  end

  // Stored free cells
  emb_rf_1r1w #(
      .WORDS(BANK_CELLS),
      .WIDTH(CODE_W)
  ) u_list (
      .clk_i  (clk_i),
      .we_i   (ram_we_q),
      .waddr_i(ram_waddr_q),
      .wdata_i(ram_wcode_q),
      .re_i   (ram_re_q),
      .raddr_i(ram_raddr_q),
      .rdata_o(ram_rdata)
  );

  assign fetch_code   = bypass_q ? bypass_code_q : ram_rdata;

  assign check_addr_o = fetch_addr_q;

  logic corrected;
  logic uncorrectable;

  // Encode each source ahead of the write select, because the select waits
  // for the allocation take, which comes late from the admission check
  emb_secded_enc #(
      .DATA_W(CELL_W),
      .ECC_EN(ECC_EN)
  ) u_enc_skid (
      .data_i(skid_q),
      .code_o(skid_code)
  );

  emb_secded_enc #(
      .DATA_W(CELL_W),
      .ECC_EN(ECC_EN)
  ) u_enc_read_free (
      .data_i(read_free_addr_i),
      .code_o(read_free_code)
  );

  emb_secded_enc #(
      .DATA_W(CELL_W),
      .ECC_EN(ECC_EN)
  ) u_enc_release (
      .data_i(release_addr_i),
      .code_o(release_code)
  );

  emb_secded_dec #(
      .DATA_W(CELL_W),
      .ECC_EN(ECC_EN)
  ) u_dec (
      .code_i         (fetch_code),
      .data_o         (fetch_data),
      .syndrome_o     (check_syndrome_o),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  assign check_corrected_o = fetch_used_q && corrected;
  assign check_uncorrectable_o = fetch_used_q && uncorrectable;

  // Counts and handshakes
  `EMB_ASSERT(a_take_needs_free, take_i |-> free_q != '0)
  `EMB_ASSERT(a_skid_no_overflow, !(skid_hold && read_free_i && release_i))
  `EMB_ASSERT(a_free_bounded, free_q <= FREE_W'(BANK_CELLS))
  `EMB_ASSERT(a_parts_bounded, (fill_q <= FREE_W'(BANK_CELLS)) && (stored_q <= FREE_W'(BANK_CELLS)))
  `EMB_ASSERT(a_free_matches_parts,
              32'(free_q) == BANK_CELLS - 32'(fill_q) + 32'(stored_q) + 32'(skid_valid_q))
  `EMB_ASSERT(a_stored_head_known, take_stored |-> stored_q != '0)

  // The checked head is ready one cycle after its fetch returns
  `EMB_ASSERT(a_take_spaced, take_i |=> !take_i)
  `EMB_ASSERT(a_head_checked, take_i |-> !fetch_q)
  `EMB_ASSERT(a_no_take_in_reset, flush_reset_i |-> !take_i)

  // RAM pins against the stored list
  `EMB_ASSERT(a_ram_we_flush, $past(flush_reset_i) |-> !ram_we_q)
  `EMB_ASSERT(a_ram_we_ahead, !$past(flush_reset_i) |-> ram_we_q == !$stable(write_ptr_q))
  `EMB_ASSERT(a_ram_waddr_ahead, ram_we_q |-> ram_waddr_q == write_ptr_q - 1'b1)
  `EMB_ASSERT(a_ram_re_ahead, (take_stored && (stored_q > FREE_W'(1))) |-> ram_re_q)
  `EMB_ASSERT(a_ram_re_stored, ram_re_q |-> !fill_avail && (stored_q > FREE_W'(1)))
  `EMB_ASSERT(a_ram_raddr_ahead, take_stored |-> ram_raddr_q == read_ptr_d)
  `EMB_ASSERT(a_ram_raddr_next, ram_re_q |-> ram_raddr_q == read_ptr_q + 1'b1)
  `EMB_ASSERT(a_bypass_second_word, bypass_d |-> stored_q == FREE_W'(2))

`ifndef SYNTHESIS
  // Shadow the list without the write delay, to check the write code, the
  // fetched word and the offered head against it
  logic [CELL_W-1:0] list_q[BANK_CELLS];
  logic [CELL_W-1:0] written_q;
  logic [CODE_W-1:0] written_code;
  logic head_bad_q;

  always_ff @(posedge clk_i) begin
    if (ram_we) begin
      list_q[write_ptr_q] <= ram_wdata;
    end
    written_q <= ram_wdata;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_bad_q <= 1'b0;
    end else if (flush_reset_i) begin
      head_bad_q <= 1'b0;
    end else if (fetch_used_q) begin
      head_bad_q <= uncorrectable;
    end
  end

  emb_secded_enc #(
      .DATA_W(CELL_W),
      .ECC_EN(ECC_EN)
  ) u_check_enc (
      .data_i(written_q),
      .code_o(written_code)
  );

  `EMB_ASSERT(a_ram_wcode_ahead, ram_we_q |-> ram_wcode_q == written_code)
  `EMB_ASSERT(a_fetch_matches_list,
              (fetch_used_q && !uncorrectable) |-> fetch_data == list_q[fetch_addr_q])
  `EMB_ASSERT(
      a_head_matches_list,
      (take_stored && (forward_valid_q || !head_bad_q)) |-> stored_head == list_q[read_ptr_q])
`endif

endmodule
