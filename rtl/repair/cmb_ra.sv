// Redundancy analysis of one SRAM instance: must-repair on the fly, then exhaustive search.
module cmb_ra
  import cmb_pkg::*;
#(
    parameter int unsigned SPARE_ROWS = 2,   // 0 to 4
    parameter int unsigned SPARE_COLS = 1,   // 0 to 2
    parameter int unsigned WIDTH      = 32,  // data bits of the instance
    parameter int unsigned BANK_W     = 0,   // bank field width of the instance
    parameter int unsigned ROW_W      = 10   // row field width of the instance
) (
    input logic i_clk,
    input logic i_rst_n,

    // pass control
    input logic         i_pass_start,  // drop everything, seed from i_seed
    input repair_word_t i_seed,        // repair applied to the instance now
    input logic         i_seal,        // every compare result of the pass is in

    // compare results, one read per cycle, never stalled
    input logic                       i_cmp_valid,
    input logic      [DATA_W_MAX-1:0] i_cmp_bits,   // 1 = failing bit, port bit order
    input mem_addr_t                  i_cmp_addr,

    // result, held until the next pass start
    output logic         o_busy,     // sealed, search not finished
    output logic         o_valid,    // verdict and word are final
    output ra_verdict_e  o_verdict,
    output repair_word_t o_word
);

  localparam int unsigned KEY_W = (BANK_W + ROW_W == 0) ? 1 : BANK_W + ROW_W;
  localparam int unsigned COL_W = (WIDTH <= 1) ? 1 : $clog2(WIDTH);
  localparam int unsigned ENTRIES = 2 * SPARE_ROWS * SPARE_COLS;
  localparam int unsigned SLOTS = (ENTRIES == 0) ? 1 : ENTRIES;
  localparam int unsigned SLOT_W = (SLOTS <= 1) ? 1 : $clog2(SLOTS);
  localparam int unsigned ROWS_N = (SPARE_ROWS == 0) ? 1 : SPARE_ROWS;
  localparam int unsigned COLS_N = (SPARE_COLS == 0) ? 1 : SPARE_COLS;
  localparam logic [MAX_SPARE_ROWS-1:0] ROW_SPARES = MAX_SPARE_ROWS'((1 << SPARE_ROWS) - 1);
  localparam logic [MAX_SPARE_COLS-1:0] COL_SPARES = MAX_SPARE_COLS'((1 << SPARE_COLS) - 1);
  localparam logic [BANK_W_MAX-1:0] BANK_MASK = BANK_W_MAX'((1 << BANK_W) - 1);
  localparam logic [ROW_W_MAX-1:0] ROW_MASK = ROW_W_MAX'((1 << ROW_W) - 1);

  // Row addresses are kept on the instance's own bank and row bits.
  function automatic logic [KEY_W-1:0] row_key(input logic [BANK_W_MAX-1:0] bank,
                                               input logic [ROW_W_MAX-1:0] row);
    return KEY_W'((32'(bank & BANK_MASK) << ROW_W) | 32'(row & ROW_MASK));
  endfunction

  function automatic logic [ROW_ADDR_W-1:0] row_field(input logic [KEY_W-1:0] key);
    logic [31:0] wide;
    wide = 32'(key);
    return {BANK_W_MAX'(wide >> ROW_W), ROW_W_MAX'(wide) & ROW_MASK};
  endfunction

  // SEED
  repair_word_t                  seed_in;
  repair_word_t                  seed_r;
  logic         [    ROWS_N-1:0] seed_row_en;
  logic         [    COLS_N-1:0] seed_col_en;
  logic         [DATA_W_MAX-1:0] seed_col_mask;
  logic                          seed_row_hit;

  always_comb begin
    seed_in = i_seed;
    for (int unsigned k = 0; k < MAX_SPARE_ROWS; k++) begin
      if (!ROW_SPARES[k]) seed_in.rows[k] = '0;
    end
    for (int unsigned k = 0; k < MAX_SPARE_COLS; k++) begin
      if (!COL_SPARES[k]) seed_in.cols[k] = '0;
    end
    for (int unsigned k = 0; k < ROWS_N; k++) seed_row_en[k] = seed_in.rows[k].en;
    for (int unsigned k = 0; k < COLS_N; k++) seed_col_en[k] = seed_in.cols[k].en;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_r <= '0;
    end else if (i_pass_start) begin
      seed_r <= seed_in;
    end
  end

  always_comb begin
    seed_col_mask = '0;
    seed_row_hit  = 1'b0;
    for (int unsigned k = 0; k < MAX_SPARE_COLS; k++) begin
      if (seed_r.cols[k].en) seed_col_mask |= DATA_W_MAX'(1) << seed_r.cols[k].bit_idx;
    end
    for (int unsigned k = 0; k < MAX_SPARE_ROWS; k++) begin
      seed_row_hit |= seed_r.rows[k].en &&
          (row_key(seed_r.rows[k].addr[ROW_ADDR_W-1-:BANK_W_MAX],
                   seed_r.rows[k].addr[ROW_W_MAX-1:0]) == row_key(i_cmp_addr.bank, i_cmp_addr.row));
    end
  end

  // INPUT AND REDUCTION
  // Results after the seal are ignored, and one in the pass-start cycle is
  // dropped.
  logic             sealed_r;
  logic             take;
  logic             in_seal_r;
  logic             in_seed_row_r;
  logic [KEY_W-1:0] in_key_r;
  logic             red_valid;
  logic             red_seal_r;
  logic             red_seed_row_r;
  logic [KEY_W-1:0] red_key_r;
  logic [      1:0] red_count;
  logic [COL_W-1:0] red_first;
  logic [COL_W-1:0] red_second;
  logic             red_seed_col;

  assign take = !i_pass_start && !sealed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) begin
      sealed_r   <= 1'b0;
      in_seal_r  <= 1'b0;
      red_seal_r <= 1'b0;
    end else begin
      sealed_r   <= sealed_r || i_seal;
      in_seal_r  <= take && i_seal;
      red_seal_r <= in_seal_r;
    end
  end

  always_ff @(posedge i_clk) begin
    in_seed_row_r  <= seed_row_hit;
    in_key_r       <= row_key(i_cmp_addr.bank, i_cmp_addr.row);
    red_seed_row_r <= in_seed_row_r;
    red_key_r      <= in_key_r;
  end

  cmb_ra_reduce #(
      .WIDTH(WIDTH),
      .COL_W(COL_W)
  ) u_reduce (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_pass_start),
      .i_valid   (take && i_cmp_valid),
      .i_bits    (i_cmp_bits),
      .i_col_mask(seed_col_mask),
      .o_valid   (red_valid),
      .o_count   (red_count),
      .o_first   (red_first),
      .o_second  (red_second),
      .o_seed_hit(red_seed_col)
  );

  // MUST-REPAIR
  logic                         store_seal_done;
  logic                         store_dead;
  logic                         store_fail_seen;
  logic [       2:0]            free_rows;
  logic [       1:0]            free_cols;
  logic [ SLOTS-1:0]            cell_valid;
  logic [ SLOTS-1:0][KEY_W-1:0] cell_row;
  logic [ SLOTS-1:0][COL_W-1:0] cell_col;
  logic [ROWS_N-1:0]            prom_row_en;
  logic [ROWS_N-1:0][KEY_W-1:0] prom_row;
  logic [COLS_N-1:0]            prom_col_en;
  logic [COLS_N-1:0][COL_W-1:0] prom_col;
  logic                         probe;
  logic [SLOT_W-1:0]            probe_idx;
  logic [ SLOTS-1:0]            probe_match;

  cmb_ra_store #(
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS),
      .KEY_W     (KEY_W),
      .COL_W     (COL_W)
  ) u_store (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_pass_start),
      .i_seed_row_en(seed_row_en),
      .i_seed_col_en(seed_col_en),
      .i_valid      (red_valid && red_count != 2'd0),
      .i_seal       (red_seal_r),
      .i_seed_hit   (red_seed_row_r || red_seed_col),
      .i_key        (red_key_r),
      .i_count      (red_count),
      .i_first      (red_first),
      .i_second     (red_second),
      .i_probe      (probe),
      .i_probe_idx  (probe_idx),
      .o_probe_match(probe_match),
      .o_seal_done  (store_seal_done),
      .o_dead       (store_dead),
      .o_fail_seen  (store_fail_seen),
      .o_free_rows  (free_rows),
      .o_free_cols  (free_cols),
      .o_cell_valid (cell_valid),
      .o_cell_row   (cell_row),
      .o_cell_col   (cell_col),
      .o_prom_row_en(prom_row_en),
      .o_prom_row   (prom_row),
      .o_prom_col_en(prom_col_en),
      .o_prom_col   (prom_col)
  );

  // SEARCH
  logic                         search_start;
  logic                         search_busy;
  logic                         search_done;
  logic                         search_found;
  logic [       1:0]            search_col_count;
  logic [ COL_W-1:0]            search_col_low;
  logic [ COL_W-1:0]            search_col_high;
  logic [       2:0]            search_row_count;
  logic [ROWS_N-1:0][KEY_W-1:0] search_rows;
  logic                         settle_now;

  assign settle_now   = store_seal_done && (store_dead || !store_fail_seen || cell_valid == '0);
  assign search_start = store_seal_done && !settle_now;

  cmb_ra_search #(
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS),
      .KEY_W     (KEY_W),
      .COL_W     (COL_W)
  ) u_search (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_pass_start),
      .i_start      (search_start),
      .i_cell_valid (cell_valid),
      .i_cell_row   (cell_row),
      .i_cell_col   (cell_col),
      .i_free_rows  (free_rows),
      .i_free_cols  (free_cols),
      .o_probe      (probe),
      .o_probe_idx  (probe_idx),
      .i_probe_match(probe_match),
      .o_busy       (search_busy),
      .o_done       (search_done),
      .o_found      (search_found),
      .o_col_count  (search_col_count),
      .o_col_low    (search_col_low),
      .o_col_high   (search_col_high),
      .o_row_count  (search_row_count),
      .o_rows       (search_rows)
  );

  // MERGED WORD
  // New spares fill the free indices from the lowest up, promoted lines
  // first because they already hold theirs.
  repair_word_t merged;

  always_comb begin
    logic [2:0] rows_left;
    logic [1:0] cols_left;

    merged    = seed_r;
    rows_left = search_row_count;
    cols_left = search_col_count;
    for (int unsigned k = 0; k < ROWS_N; k++) begin
      if (!ROW_SPARES[k]) begin
        merged.rows[k] = '0;
      end else if (prom_row_en[k]) begin
        merged.rows[k] = '{en: 1'b1, addr: row_field(prom_row[k])};
      end else if (!seed_r.rows[k].en && rows_left != '0) begin
        merged.rows[k] = '{en: 1'b1, addr: row_field(search_rows[search_row_count-rows_left])};
        rows_left      = rows_left - 3'd1;
      end
    end
    for (int unsigned k = 0; k < COLS_N; k++) begin
      if (!COL_SPARES[k]) begin
        merged.cols[k] = '0;
      end else if (prom_col_en[k]) begin
        merged.cols[k] = '{en: 1'b1, bit_idx: BIT_IDX_W'(prom_col[k])};
      end else if (!seed_r.cols[k].en && cols_left != '0) begin
        merged.cols[k] = '{
            en: 1'b1,
            bit_idx: BIT_IDX_W'((cols_left == search_col_count) ? search_col_low : search_col_high)
        };
        cols_left = cols_left - 2'd1;
      end
    end
  end

  // RESULT
  logic         settle;
  ra_verdict_e  verdict_nxt;
  repair_word_t word_nxt;
  logic         busy_r;
  logic         valid_r;
  ra_verdict_e  verdict_r;
  repair_word_t word_r;

  assign settle = settle_now || search_done;

  always_comb begin
    if (store_dead || (search_done && !search_found)) begin
      verdict_nxt = RA_UNREPAIRABLE;
      word_nxt    = seed_r;
    end else if (!store_fail_seen) begin
      verdict_nxt = RA_CLEAN;
      word_nxt    = seed_r;
    end else begin
      verdict_nxt = RA_REPAIRABLE;
      word_nxt    = merged;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) begin
      busy_r    <= 1'b0;
      valid_r   <= 1'b0;
      verdict_r <= RA_NOT_RUN;
      word_r    <= '0;
    end else begin
      if (take && i_seal) busy_r <= 1'b1;
      if (settle) begin
        busy_r    <= 1'b0;
        valid_r   <= 1'b1;
        verdict_r <= verdict_nxt;
        word_r    <= word_nxt;
      end
    end
  end

  assign o_busy    = busy_r;
  assign o_valid   = valid_r;
  assign o_verdict = verdict_r;
  assign o_word    = word_r;

  logic unused;
  assign unused = ^{i_cmp_addr.col, search_busy};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_valid_after_seal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(valid_r) |-> sealed_r)
  else $error("cmb_ra: verdict without a seal");

  a_settle_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_pass_start) settle |-> !valid_r)
  else $error("cmb_ra: verdict settled twice");

  a_busy_until_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(busy_r && valid_r))
  else $error("cmb_ra: busy and valid together");

  a_not_run_until_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !valid_r |-> (verdict_r == RA_NOT_RUN && word_r == '0))
  else $error("cmb_ra: result shown before it is valid");

  a_search_only_sealed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) search_busy |-> busy_r)
  else $error("cmb_ra: search outside the sealed window");

  // A spare that the analysis enables never shares its address with another
  // enabled spare of its kind. Pairs of seeded spares are the host's choice.
  logic [MAX_SPARE_ROWS-1:0][KEY_W-1:0] word_key;
  logic                                 twin_spare;

  always_comb begin
    twin_spare = 1'b0;
    for (int unsigned j = 0; j < MAX_SPARE_ROWS; j++) begin
      word_key[j] = row_key(word_r.rows[j].addr[ROW_ADDR_W-1-:BANK_W_MAX],
                            word_r.rows[j].addr[ROW_W_MAX-1:0]);
    end
    for (int unsigned j = 0; j < MAX_SPARE_ROWS; j++) begin
      for (int unsigned k = 0; k < j; k++) begin
        if (word_r.rows[j].en && word_r.rows[k].en && !(seed_r.rows[j].en && seed_r.rows[k].en) &&
            (word_key[j] == word_key[k])) begin
          twin_spare = 1'b1;
        end
      end
    end
    if (word_r.cols[0].en && word_r.cols[1].en && !(seed_r.cols[0].en && seed_r.cols[1].en) &&
        (word_r.cols[0].bit_idx == word_r.cols[1].bit_idx)) begin
      twin_spare = 1'b1;
    end
  end

  a_no_twin_spare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> !twin_spare)
  else $error("cmb_ra: two spares of one kind enabled on one address");
`endif

endmodule
