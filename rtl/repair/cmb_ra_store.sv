// Fault store and must-repair update of the redundancy analysis, one failing read per cycle.
module cmb_ra_store #(
    parameter  int unsigned SPARE_ROWS = 2,
    parameter  int unsigned SPARE_COLS = 1,
    parameter  int unsigned KEY_W      = 10,                                  // {bank, row} bits
    parameter  int unsigned COL_W      = 5,                                   // bit index bits
    localparam int unsigned ENTRIES    = 2 * SPARE_ROWS * SPARE_COLS,
    localparam int unsigned SLOTS      = (ENTRIES == 0) ? 1 : ENTRIES,
    localparam int unsigned SLOT_W     = (SLOTS <= 1) ? 1 : $clog2(SLOTS),
    localparam int unsigned ROWS_N     = (SPARE_ROWS == 0) ? 1 : SPARE_ROWS,
    localparam int unsigned COLS_N     = (SPARE_COLS == 0) ? 1 : SPARE_COLS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_clear,        // pass start
    input logic [ROWS_N-1:0] i_seed_row_en,  // sampled at i_clear
    input logic [COLS_N-1:0] i_seed_col_en,  // sampled at i_clear

    // failing read, compare stage
    input logic             i_valid,
    input logic             i_seal,
    input logic             i_seed_hit,  // seeded row read or seeded column failed
    input logic [KEY_W-1:0] i_key,
    input logic [      1:0] i_count,     // 1 to 3, 3 means 3 or more
    input logic [COL_W-1:0] i_first,
    input logic [COL_W-1:0] i_second,

    // row probe of the search, match one cycle later
    input  logic              i_probe,
    input  logic [SLOT_W-1:0] i_probe_idx,
    output logic [ SLOTS-1:0] o_probe_match,

    // state
    output logic                         o_seal_done,    // state is final
    output logic                         o_dead,         // unrepairable
    output logic                         o_fail_seen,
    output logic [       2:0]            o_free_rows,
    output logic [       1:0]            o_free_cols,
    output logic [ SLOTS-1:0]            o_cell_valid,
    output logic [ SLOTS-1:0][KEY_W-1:0] o_cell_row,
    output logic [ SLOTS-1:0][COL_W-1:0] o_cell_col,
    output logic [ROWS_N-1:0]            o_prom_row_en,
    output logic [ROWS_N-1:0][KEY_W-1:0] o_prom_row,
    output logic [COLS_N-1:0]            o_prom_col_en,
    output logic [COLS_N-1:0][COL_W-1:0] o_prom_col
);

  localparam logic [2:0] ROWS_ALL = 3'(SPARE_ROWS);
  localparam logic [1:0] COLS_ALL = 2'(SPARE_COLS);

  // STATE
  logic [ SLOTS-1:0]            cell_valid_r;
  logic [ SLOTS-1:0][KEY_W-1:0] cell_row_r;
  logic [ SLOTS-1:0][COL_W-1:0] cell_col_r;
  logic [ROWS_N-1:0]            prom_row_en_r;
  logic [ROWS_N-1:0][KEY_W-1:0] prom_row_r;
  logic [COLS_N-1:0]            prom_col_en_r;
  logic [COLS_N-1:0][COL_W-1:0] prom_col_r;
  logic [ROWS_N-1:0]            seed_row_en_r;
  logic [COLS_N-1:0]            seed_col_en_r;
  logic [       2:0]            free_rows_r;
  logic [       1:0]            free_cols_r;
  logic                         dead_r;
  logic                         fail_seen_r;
  logic                         seal_done_r;

  // Writes of the previous update, for forwarding into the compare results
  logic [ SLOTS-1:0]            last_wr_first_r;  // cell of the first position
  logic [ SLOTS-1:0]            last_wr_second_r;  // cell of the second position
  logic [ROWS_N-1:0]            last_row_r;
  logic [COLS_N-1:0]            last_col_first_r;
  logic [COLS_N-1:0]            last_col_second_r;

  // COMPARE STAGE
  logic                         upd_valid_r;
  logic                         upd_seal_r;
  logic                         upd_seed_hit_r;
  logic [ KEY_W-1:0]            upd_key_r;
  logic [       1:0]            upd_count_r;
  logic [ COL_W-1:0]            upd_first_r;
  logic [ COL_W-1:0]            upd_second_r;
  logic [ SLOTS-1:0]            row_match_r;
  logic [ SLOTS-1:0]            first_col_match_r;
  logic [ SLOTS-1:0]            second_col_match_r;
  logic [ROWS_N-1:0]            prom_row_hit_r;
  logic [COLS_N-1:0]            prom_first_hit_r;
  logic [COLS_N-1:0]            prom_second_hit_r;
  logic                         fwd_key_r;  // same row as the read in update
  logic [       1:0][      1:0] fwd_col_r;  // [this position][position in update]
  logic [ KEY_W-1:0]            probe_key;

  assign probe_key = i_probe ? cell_row_r[i_probe_idx] : i_key;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      upd_valid_r <= 1'b0;
      upd_seal_r  <= 1'b0;
    end else begin
      upd_valid_r <= i_valid;
      upd_seal_r  <= i_seal;
    end
  end

  always_ff @(posedge i_clk) begin
    upd_seed_hit_r <= i_seed_hit;
    upd_key_r      <= i_key;
    upd_count_r    <= i_count;
    upd_first_r    <= i_first;
    upd_second_r   <= i_second;
    for (int unsigned j = 0; j < SLOTS; j++) begin
      row_match_r[j]    <= (cell_row_r[j] == probe_key);
      first_col_match_r[j]  <= (cell_col_r[j] == i_first);
      second_col_match_r[j] <= (cell_col_r[j] == i_second);
    end
    for (int unsigned k = 0; k < ROWS_N; k++) prom_row_hit_r[k] <= (prom_row_r[k] == i_key);
    for (int unsigned k = 0; k < COLS_N; k++) begin
      prom_first_hit_r[k]  <= (prom_col_r[k] == i_first);
      prom_second_hit_r[k] <= (prom_col_r[k] == i_second);
    end
    fwd_key_r       <= (i_key == upd_key_r);
    fwd_col_r[0][0] <= (i_first == upd_first_r);
    fwd_col_r[0][1] <= (i_first == upd_second_r);
    fwd_col_r[1][0] <= (i_second == upd_first_r);
    fwd_col_r[1][1] <= (i_second == upd_second_r);
  end

  assign o_probe_match = row_match_r & cell_valid_r;

  // FORWARDED MATCHES
  // The compare saw the store before the previous update, so slots and lines
  // written by that update take the direct compare of the two reads.
  logic [SLOTS-1:0] row_match;
  logic [SLOTS-1:0] first_col_match;
  logic [SLOTS-1:0] second_col_match;
  logic             row_covered;
  logic             first_covered;
  logic             second_covered;

  always_comb begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      row_match[j] = cell_valid_r[j] &&
          ((last_wr_first_r[j] || last_wr_second_r[j]) ? fwd_key_r : row_match_r[j]);
      first_col_match[j] = cell_valid_r[j] &&
          (last_wr_first_r[j] ? fwd_col_r[0][0] :
           last_wr_second_r[j] ? fwd_col_r[0][1] : first_col_match_r[j]);
      second_col_match[j] = cell_valid_r[j] &&
          (last_wr_first_r[j] ? fwd_col_r[1][0] :
           last_wr_second_r[j] ? fwd_col_r[1][1] : second_col_match_r[j]);
    end
    row_covered    = 1'b0;
    first_covered  = 1'b0;
    second_covered = 1'b0;
    for (int unsigned k = 0; k < ROWS_N; k++) begin
      row_covered |= prom_row_en_r[k] && (last_row_r[k] ? fwd_key_r : prom_row_hit_r[k]);
    end
    for (int unsigned k = 0; k < COLS_N; k++) begin
      first_covered |= prom_col_en_r[k] &&
          (last_col_first_r[k] ? fwd_col_r[0][0] :
           last_col_second_r[k] ? fwd_col_r[0][1] : prom_first_hit_r[k]);
      second_covered |= prom_col_en_r[k] &&
          (last_col_first_r[k] ? fwd_col_r[1][0] :
           last_col_second_r[k] ? fwd_col_r[1][1] : prom_second_hit_r[k]);
    end
  end

  // FREE SLOTS AND SPARES
  logic [ SLOTS-1:0] slot_one;
  logic [ SLOTS-1:0] slot_two;
  logic [ROWS_N-1:0] row_spare;
  logic [COLS_N-1:0] col_spare_one;
  logic [COLS_N-1:0] col_spare_two;

  always_comb begin
    logic [ SLOTS-1:0] open_slots;
    logic [COLS_N-1:0] open_cols;
    logic [ROWS_N-1:0] open_rows;

    open_slots    = (ENTRIES == 0) ? '0 : ~cell_valid_r;
    slot_one      = open_slots & (~open_slots + SLOTS'(1));
    open_slots    = open_slots & ~slot_one;
    slot_two      = open_slots & (~open_slots + SLOTS'(1));

    open_rows     = (SPARE_ROWS == 0) ? '0 : ~(seed_row_en_r | prom_row_en_r);
    row_spare     = open_rows & (~open_rows + ROWS_N'(1));

    open_cols     = (SPARE_COLS == 0) ? '0 : ~(seed_col_en_r | prom_col_en_r);
    col_spare_one = open_cols & (~open_cols + COLS_N'(1));
    open_cols     = open_cols & ~col_spare_one;
    col_spare_two = open_cols & (~open_cols + COLS_N'(1));
  end

  // MUST-REPAIR DECISION
  // The cells of a read are its failing bits outside promoted columns. Cell A
  // is the lower one and cell B the higher one when there are two. With three
  // or more failing bits the row is promoted whatever the columns, because at
  // most two of them can sit in promoted columns and one column spare fewer
  // is left for each.
  logic             active;
  logic             use_first;
  logic             use_second;
  logic             a_is_second;
  logic [      1:0] cells;
  logic             need_row;
  logic [SLOTS-1:0] a_match;
  logic             a_col_rule;
  logic             a_row_rule;
  logic             a_exists;
  logic             b_col_rule;
  logic             b_row_keep;
  logic             b_row_stored;
  logic             b_row_drop;
  logic             b_exists;

  logic             set_dead;
  logic             take_row;
  logic             a_take_col;
  logic             a_store;
  logic             b_take_col;
  logic             b_store;

  assign active = upd_valid_r && !dead_r;
  assign use_first = (upd_count_r == 2'd1 || upd_count_r == 2'd2) && !first_covered;
  assign use_second = (upd_count_r == 2'd2) && !second_covered;
  assign a_is_second = !use_first;
  assign cells = 2'(use_first) + 2'(use_second);
  assign need_row = (upd_count_r == 2'd3) || (cells > free_cols_r);
  assign a_match = a_is_second ? second_col_match : first_col_match;

  assign a_col_rule = $countones(a_match & ~row_match) >= int'(free_rows_r);
  assign a_row_rule = $countones(row_match & ~a_match) >= int'(free_cols_r);
  assign a_exists = |(row_match & a_match);

  // Row counts of cell B for each outcome of cell A
  assign b_col_rule = $countones(second_col_match & ~row_match) >= int'(free_rows_r);
  assign b_row_keep = $countones(row_match & ~second_col_match) >= int'(free_cols_r);
  assign b_row_stored = $countones(row_match & ~second_col_match) + 1 >= int'(free_cols_r);
  assign b_row_drop = $countones(
      row_match & ~second_col_match & ~first_col_match
  ) + 1 >= int'(free_cols_r);
  assign b_exists = |(row_match & second_col_match);

  always_comb begin
    logic a_row;
    logic b_row;

    set_dead   = 1'b0;
    take_row   = 1'b0;
    a_take_col = 1'b0;
    a_store    = 1'b0;
    b_take_col = 1'b0;
    b_store    = 1'b0;
    a_row      = 1'b0;
    b_row      = 1'b0;

    if (!active) begin
      set_dead = 1'b0;
    end else if (upd_seed_hit_r) begin
      set_dead = 1'b1;
    end else if (row_covered || (!need_row && cells == 2'd0)) begin
      set_dead = 1'b0;
    end else if (need_row) begin
      set_dead = (free_rows_r == '0);
      take_row = (free_rows_r != '0);
    end else begin
      // cell A
      if (a_col_rule) begin
        a_take_col = 1'b1;
      end else if (a_row_rule) begin
        a_row = 1'b1;
      end else if (!a_exists) begin
        a_store = 1'b1;
      end

      // cell B, the second position when both are left
      if (use_first && use_second && !a_row) begin
        if (b_col_rule) begin
          b_take_col = 1'b1;
        end else if (a_take_col ? b_row_drop : (a_store ? b_row_stored : b_row_keep)) begin
          b_row = 1'b1;
        end else if (!b_exists) begin
          b_store = 1'b1;
        end
      end

      // A promoted row takes the cells of the read with it
      take_row = a_row || b_row;
      if (take_row) begin
        a_store = 1'b0;
        b_store = 1'b0;
      end
      set_dead = (a_store && slot_one == '0) || (b_store && (a_store ? slot_two : slot_one) == '0);
    end
  end

  // STATE UPDATE
  logic [ SLOTS-1:0] write_a;
  logic [ SLOTS-1:0] write_b;
  logic [ SLOTS-1:0] remove;
  logic [COLS_N-1:0] col_a;
  logic [COLS_N-1:0] col_b;
  logic [ COL_W-1:0] a_bit;

  assign write_a = a_store ? slot_one : '0;
  assign write_b = b_store ? (a_store ? slot_two : slot_one) : '0;
  assign remove  = (take_row ? row_match : '0) | (a_take_col ? a_match : '0) |
                   (b_take_col ? second_col_match : '0);
  assign col_a = a_take_col ? col_spare_one : '0;
  assign col_b = b_take_col ? (a_take_col ? col_spare_two : col_spare_one) : '0;
  assign a_bit = a_is_second ? upd_second_r : upd_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      cell_valid_r      <= '0;
      prom_row_en_r     <= '0;
      prom_col_en_r     <= '0;
      free_rows_r       <= ROWS_ALL;
      free_cols_r       <= COLS_ALL;
      dead_r            <= 1'b0;
      fail_seen_r       <= 1'b0;
      seal_done_r       <= 1'b0;
      last_wr_first_r   <= '0;
      last_wr_second_r  <= '0;
      last_row_r        <= '0;
      last_col_first_r  <= '0;
      last_col_second_r <= '0;
      seed_row_en_r     <= '0;
      seed_col_en_r     <= '0;
      if (i_clear) begin
        seed_row_en_r <= (SPARE_ROWS == 0) ? '0 : i_seed_row_en;
        seed_col_en_r <= (SPARE_COLS == 0) ? '0 : i_seed_col_en;
        free_rows_r   <= ROWS_ALL - 3'($countones((SPARE_ROWS == 0) ? '0 : i_seed_row_en));
        free_cols_r   <= COLS_ALL - 2'($countones((SPARE_COLS == 0) ? '0 : i_seed_col_en));
      end
    end else begin
      cell_valid_r      <= (cell_valid_r & ~remove) | write_a | write_b;
      prom_row_en_r     <= prom_row_en_r | (take_row ? row_spare : '0);
      prom_col_en_r     <= prom_col_en_r | col_a | col_b;
      free_rows_r       <= free_rows_r - 3'(take_row);
      free_cols_r       <= free_cols_r - 2'(a_take_col) - 2'(b_take_col);
      dead_r            <= dead_r || set_dead;
      fail_seen_r       <= fail_seen_r || upd_valid_r;
      seal_done_r       <= upd_seal_r;
      last_wr_first_r   <= a_is_second ? '0 : write_a;
      last_wr_second_r  <= (a_is_second ? write_a : '0) | write_b;
      last_row_r        <= take_row ? row_spare : '0;
      last_col_first_r  <= a_is_second ? '0 : col_a;
      last_col_second_r <= (a_is_second ? col_a : '0) | col_b;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      if (write_a[j]) begin
        cell_row_r[j] <= upd_key_r;
        cell_col_r[j] <= a_bit;
      end else if (write_b[j]) begin
        cell_row_r[j] <= upd_key_r;
        cell_col_r[j] <= upd_second_r;
      end
    end
    for (int unsigned k = 0; k < ROWS_N; k++) begin
      if (take_row && row_spare[k]) prom_row_r[k] <= upd_key_r;
    end
    for (int unsigned k = 0; k < COLS_N; k++) begin
      if (col_a[k]) prom_col_r[k] <= a_bit;
      else if (col_b[k]) prom_col_r[k] <= upd_second_r;
    end
  end

  assign o_seal_done   = seal_done_r;
  assign o_dead        = dead_r;
  assign o_fail_seen   = fail_seen_r;
  assign o_free_rows   = free_rows_r;
  assign o_free_cols   = free_cols_r;
  assign o_cell_valid  = cell_valid_r;
  assign o_cell_row    = cell_row_r;
  assign o_cell_col    = cell_col_r;
  assign o_prom_row_en = prom_row_en_r;
  assign o_prom_row    = prom_row_r;
  assign o_prom_col_en = prom_col_en_r;
  assign o_prom_col    = prom_col_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_row_spare_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_row |-> (row_spare != '0))
  else $error("cmb_ra_store: row promoted without a free spare");

  a_col_spare_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_take_col |-> col_a != '0)
  else $error("cmb_ra_store: column promoted without a free spare");

  a_col_spare_free_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take_col |-> col_b != '0)
  else $error("cmb_ra_store: column promoted without a free spare");

  a_free_rows_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) 32'(free_rows_r) + $countones(
      seed_row_en_r | prom_row_en_r
  ) == SPARE_ROWS)
  else $error("cmb_ra_store: free row count out of step");

  a_free_cols_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) 32'(free_cols_r) + $countones(
      seed_col_en_r | prom_col_en_r
  ) == SPARE_COLS)
  else $error("cmb_ra_store: free column count out of step");

  a_no_store_without_spares :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((ENTRIES == 0) && (a_store || b_store)))
  else $error("cmb_ra_store: cell stored in an instance without a store");

  a_row_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active && !dead_r |-> $countones(
      row_match
  ) <= SPARE_COLS)
  else $error("cmb_ra_store: stored row holds more cells than spare columns");

  a_writes_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((write_a & write_b) == '0) && (((write_a | write_b) & cell_valid_r) == '0))
  else $error("cmb_ra_store: cell written over a held slot");

  a_no_probe_in_traffic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_probe |-> !i_valid)
  else $error("cmb_ra_store: probe during a compare");
`endif

endmodule
