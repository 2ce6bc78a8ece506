// Sequential exhaustive cover search over the fault store left after must-repair.
module cmb_ra_search #(
    parameter int unsigned SPARE_ROWS = 2,
    parameter int unsigned SPARE_COLS = 1,
    parameter int unsigned KEY_W = 10,
    parameter int unsigned COL_W = 5,
    localparam int unsigned ENTRIES = 2 * SPARE_ROWS * SPARE_COLS,
    localparam int unsigned SLOTS = (ENTRIES == 0) ? 1 : ENTRIES,
    localparam int unsigned SLOT_W = (SLOTS <= 1) ? 1 : $clog2(SLOTS),
    localparam int unsigned ROWS_N = (SPARE_ROWS == 0) ? 1 : SPARE_ROWS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,  // pass start, drops a running search
    input logic i_start,  // the store is final

    input logic [SLOTS-1:0]            i_cell_valid,
    input logic [SLOTS-1:0][KEY_W-1:0] i_cell_row,
    input logic [SLOTS-1:0][COL_W-1:0] i_cell_col,
    input logic [      2:0]            i_free_rows,
    input logic [      1:0]            i_free_cols,

    // row probe into the store compare
    output logic              o_probe,
    output logic [SLOT_W-1:0] o_probe_idx,
    input  logic [ SLOTS-1:0] i_probe_match, // one cycle after the probe

    // cover, held from o_done until the next start
    output logic                         o_busy,
    output logic                         o_done,       // one-cycle pulse
    output logic                         o_found,
    output logic [       1:0]            o_col_count,
    output logic [ COL_W-1:0]            o_col_low,
    output logic [ COL_W-1:0]            o_col_high,
    output logic [       2:0]            o_row_count,
    output logic [ROWS_N-1:0][KEY_W-1:0] o_rows        // ascending
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SCAN,
    ST_ENUM,
    ST_DRAIN,
    ST_SORT
  } state_e;

  localparam int unsigned LAST = SLOTS - 1;

  typedef struct packed {
    logic [1:0]       size;
    logic [COL_W-1:0] low;
    logic [COL_W-1:0] high;
  } cand_key_t;

  state_e                         state_r;
  logic   [SLOT_W-1:0]            idx_r;
  logic   [SLOT_W-1:0]            cand_k_r;
  logic                           cand_empty_r;
  logic                           done_r;

  // ROW PARTNERS
  // partner_r[j] marks the lower cells on the row of cell j, so a row is
  // counted once at its lowest uncovered cell.
  logic                           capture_r;
  logic   [SLOT_W-1:0]            capture_idx_r;
  logic   [ SLOTS-1:0][SLOTS-1:0] partner_r;

  assign o_probe     = (state_r == ST_SCAN);
  assign o_probe_idx = idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      capture_r     <= 1'b0;
      capture_idx_r <= '0;
    end else begin
      capture_r     <= o_probe;
      capture_idx_r <= idx_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture_r) begin
      for (int unsigned j = 0; j < SLOTS; j++) begin
        if (SLOT_W'(j) == capture_idx_r) begin
          partner_r[j] <= i_probe_match & ((SLOTS'(1) << j) - SLOTS'(1));
        end
      end
    end
  end

  // CANDIDATE ISSUE
  // The empty set goes first, then one pair of cells per cycle. A pair names
  // the columns of its two cells, one column when they share it.
  logic                  issue;
  logic                  issue_last;
  logic                  issue_ok;
  logic      [SLOTS-1:0] issue_uncov;
  cand_key_t             issue_key;

  assign issue = (state_r == ST_ENUM);

  always_comb begin
    logic [COL_W-1:0] col_i;
    logic [COL_W-1:0] col_k;

    col_i = i_cell_col[idx_r];
    col_k = i_cell_col[cand_k_r];

    if (cand_empty_r) begin
      issue_ok    = 1'b1;
      issue_uncov = i_cell_valid;
      issue_key   = '0;
      issue_last  = (i_free_cols == 2'd0) || (ENTRIES == 0);
    end else begin
      issue_ok = i_cell_valid[idx_r] && i_cell_valid[cand_k_r];
      for (int unsigned j = 0; j < SLOTS; j++) begin
        issue_uncov[j] = i_cell_valid[j] && (i_cell_col[j] != col_i) && (i_cell_col[j] != col_k);
      end
      if (col_i == col_k) begin
        issue_key = '{size: 2'd1, low: col_i, high: col_i};
      end else if (col_i < col_k) begin
        issue_key = '{size: 2'd2, low: col_i, high: col_k};
      end else begin
        issue_key = '{size: 2'd2, low: col_k, high: col_i};
      end
      issue_last = (32'(idx_r) == LAST);
    end
  end

  // CANDIDATE CHECK
  logic                  check_valid_r;
  logic      [SLOTS-1:0] check_uncov_r;
  cand_key_t             check_key_r;
  logic      [SLOTS-1:0] check_term;
  logic                  check_fits;
  logic                  best_found_r;
  cand_key_t             best_key_r;
  logic      [SLOTS-1:0] best_term_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      check_valid_r <= 1'b0;
    end else begin
      check_valid_r <= issue && issue_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    check_uncov_r <= issue_uncov;
    check_key_r   <= issue_key;
  end

  always_comb begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      check_term[j] = check_uncov_r[j] && !(|(check_uncov_r & partner_r[j]));
    end
  end

  assign check_fits = $countones(check_term) <= int'(i_free_rows);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      best_found_r <= 1'b0;
      best_key_r   <= '0;
      best_term_r  <= '0;
    end else if (check_valid_r && check_fits && (!best_found_r || check_key_r < best_key_r)) begin
      best_found_r <= 1'b1;
      best_key_r   <= check_key_r;
      best_term_r  <= check_term;
    end
  end

  // ROW SORT
  // One cell per cycle, each marked row is inserted into an ascending list.
  logic [ROWS_N-1:0][KEY_W-1:0] rows_r;
  logic [       2:0]            row_count_r;
  logic                         sort_take;

  assign sort_take = (state_r == ST_SORT) && best_term_r[idx_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      row_count_r <= '0;
    end else if (sort_take) begin
      row_count_r <= row_count_r + 3'd1;
    end
  end

  logic [KEY_W-1:0] sort_key;
  logic [      2:0] sort_pos;

  always_comb begin
    sort_key = i_cell_row[idx_r];
    sort_pos = '0;
    for (int unsigned m = 0; m < ROWS_N; m++) begin
      if (3'(m) < row_count_r && rows_r[m] < sort_key) sort_pos = sort_pos + 3'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sort_take) begin
      for (int unsigned m = 0; m < ROWS_N; m++) begin
        if (3'(m) == sort_pos) rows_r[m] <= sort_key;
      end
      for (int unsigned m = 1; m < ROWS_N; m++) begin
        if (3'(m) > sort_pos) rows_r[m] <= rows_r[m-1];
      end
    end
  end

  // SEQUENCE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r      <= ST_IDLE;
      idx_r        <= '0;
      cand_k_r     <= '0;
      cand_empty_r <= 1'b0;
      done_r       <= 1'b0;
    end else begin
      done_r <= 1'b0;
      unique case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_SCAN;
            idx_r   <= '0;
          end
        end

        ST_SCAN: begin
          idx_r <= idx_r + SLOT_W'(1);
          if (32'(idx_r) == LAST) begin
            state_r      <= ST_ENUM;
            idx_r        <= '0;
            cand_k_r     <= '0;
            cand_empty_r <= 1'b1;
          end
        end

        ST_ENUM: begin
          cand_empty_r <= 1'b0;
          if (issue_last) begin
            state_r <= ST_DRAIN;
          end else if (cand_empty_r) begin
            idx_r    <= '0;
            cand_k_r <= '0;
          end else if (i_free_cols == 2'd2 && 32'(cand_k_r) != LAST) begin
            cand_k_r <= cand_k_r + SLOT_W'(1);
          end else begin
            idx_r    <= idx_r + SLOT_W'(1);
            cand_k_r <= idx_r + SLOT_W'(1);
          end
        end

        ST_DRAIN: begin
          state_r <= ST_SORT;
          idx_r   <= '0;
        end

        ST_SORT: begin
          idx_r <= idx_r + SLOT_W'(1);
          if (32'(idx_r) == LAST) begin
            state_r <= ST_IDLE;
            done_r  <= 1'b1;
          end
        end

        default: state_r <= ST_IDLE;
      endcase
    end
  end

  assign o_busy      = (state_r != ST_IDLE);
  assign o_done      = done_r;
  assign o_found     = best_found_r;
  assign o_col_count = best_key_r.size;
  assign o_col_low   = best_key_r.low;
  assign o_col_high  = best_key_r.high;
  assign o_row_count = row_count_r;
  assign o_rows      = rows_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_start |-> state_r == ST_IDLE)
  else $error("cmb_ra_search: start while searching");

  a_cover_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    done_r && best_found_r |-> row_count_r <= i_free_rows && best_key_r.size <= i_free_cols)
  else $error("cmb_ra_search: cover exceeds the free spares");

  for (genvar m = 1; m < ROWS_N; m++) begin : g_sorted
    a_sort_ascending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      done_r && 32'(row_count_r) > m |-> rows_r[m-1] < rows_r[m])
    else $error("cmb_ra_search: rows out of order");
  end

  a_store_still :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_busy |=> $stable(
      i_cell_valid
  ))
  else $error("cmb_ra_search: store changed during the search");
`endif

endmodule
