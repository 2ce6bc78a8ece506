// Greedy grouping of the selected instances within the toggle budget.
module cmb_scheduler
  import cmb_pkg::*;
#(
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_INST-1:0] i_inst_sel,
    input logic [BUDGET_W-1:0] i_toggle_budget,
    input logic                i_run_start,      // START accepted for a memory run
    input logic                i_rewind,         // retest pass, groups run again from the first
    input logic                i_run_active,
    input logic                i_grp_next,

    output logic                o_grp_valid,
    output logic [NUM_INST-1:0] o_grp_mask,
    output logic [ DEPTH_W-1:0] o_grp_depth_max,
    output logic [    AW_W-1:0] o_grp_aw_max,
    output logic                o_grp_last,
    output logic                o_grp_empty,
    output logic [NUM_INST-1:0] o_overweight,
    output logic [NUM_INST-1:0] o_test_mode
);

  localparam int unsigned IDX_W = clog2_min1(NUM_INST);

  // INSTANCE CONSTANTS
  typedef logic [NUM_INST-1:0][WEIGHT_W-1:0] weight_table_t;
  typedef logic [NUM_INST-1:0][DEPTH_W-1:0] depth_table_t;
  typedef logic [NUM_INST-1:0][AW_W-1:0] aw_table_t;

  function automatic weight_table_t weight_table();
    weight_table_t table_value;
    for (int unsigned i = 0; i < NUM_INST; i++) table_value[i] = cmb_cfg_pkg::INST[i].weight;
    return table_value;
  endfunction

  function automatic depth_table_t depth_table();
    depth_table_t table_value;
    for (int unsigned i = 0; i < NUM_INST; i++) table_value[i] = cmb_cfg_pkg::INST[i].depth;
    return table_value;
  endfunction

  // Address width is the sum of the bank, row and column field widths
  function automatic aw_table_t aw_table();
    aw_table_t table_value;
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      table_value[i] =
          AW_W'($clog2(int'(cmb_cfg_pkg::INST[i].banks)) + $clog2(int'(cmb_cfg_pkg::INST[i].rows)) +
                $clog2(int'(cmb_cfg_pkg::INST[i].colmux)));
    end
    return table_value;
  endfunction

  localparam weight_table_t WEIGHT = weight_table();
  localparam depth_table_t DEPTH = depth_table();
  localparam aw_table_t AW = aw_table();

  // CONFIGURATION CAPTURE
  logic [NUM_INST-1:0] sel_q_r;
  logic [BUDGET_W-1:0] budget_q_r;
  logic                run_active_q_r;
  logic                config_changed;
  logic                restart;
  logic                run_end;

  // The selection and budget only change while idle, because the register
  // file refuses those writes during a run. A change seen late is applied
  // once the run has ended.
  assign config_changed = (i_inst_sel != sel_q_r) || (i_toggle_budget != budget_q_r);
  assign restart = config_changed & !i_run_active;
  assign run_end = (run_active_q_r & !i_run_active) | i_rewind;

  // GROUP STATE
  logic [NUM_INST-1:0] pending_r;  // selected, not yet in a formed group
  logic                scan_r;
  logic [   IDX_W-1:0] ptr_r;
  logic [NUM_INST-1:0] form_mask_r;
  logic [BUDGET_W-1:0] headroom_r;
  logic [ DEPTH_W-1:0] form_depth_r;
  logic [    AW_W-1:0] form_aw_r;
  logic                form_seen_r;  // group holds an instance
  logic                form_open_r;  // group takes more instances
  logic                first_pass_r;  // pass forms the first group of a run

  logic                cur_valid_r;
  logic [NUM_INST-1:0] cur_mask_r;
  logic [ DEPTH_W-1:0] cur_depth_r;
  logic [    AW_W-1:0] cur_aw_r;
  logic                cur_last_r;

  logic                next_valid_r;
  logic [NUM_INST-1:0] next_mask_r;
  logic [ DEPTH_W-1:0] next_depth_r;
  logic [    AW_W-1:0] next_aw_r;
  logic                next_last_r;

  logic                first_valid_r;
  logic [NUM_INST-1:0] first_mask_r;
  logic [ DEPTH_W-1:0] first_depth_r;
  logic [    AW_W-1:0] first_aw_r;
  logic                first_last_r;

  logic                empty_r;
  logic [NUM_INST-1:0] overweight_r;
  logic [NUM_INST-1:0] test_mode_r;

  // SCAN STEP
  logic                candidate;
  logic [WEIGHT_W-1:0] weight;
  logic                fits;
  logic                take;
  logic                pass_done;
  logic                pass_start;
  logic [NUM_INST-1:0] formed_mask;
  logic [ DEPTH_W-1:0] formed_depth;
  logic [    AW_W-1:0] formed_aw;
  logic                formed_last;
  logic                pop;

  assign candidate = pending_r[ptr_r];
  assign weight = WEIGHT[ptr_r];
  assign fits = BUDGET_W'(weight) <= headroom_r;

  // The lowest remaining instance is always taken, even when its weight alone
  // exceeds the budget. The group is then closed so that it runs alone.
  assign take = scan_r & candidate & form_open_r & (fits | !form_seen_r);
  assign pass_done = scan_r && (32'(ptr_r) == NUM_INST - 1);
  assign pass_start = !scan_r && !next_valid_r && (pending_r != '0);

  always_comb begin
    formed_mask = form_mask_r;
    formed_depth = form_depth_r;
    formed_aw = form_aw_r;
    if (take) begin
      formed_mask[ptr_r] = 1'b1;
      if (DEPTH[ptr_r] > form_depth_r) formed_depth = DEPTH[ptr_r];
      if (AW[ptr_r] > form_aw_r) formed_aw = AW[ptr_r];
    end
    formed_last = (pending_r & ~formed_mask) == '0;
  end

  assign pop = i_grp_next & cur_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_q_r        <= '0;
      budget_q_r     <= '0;
      run_active_q_r <= 1'b0;
      pending_r      <= '0;
      scan_r         <= 1'b0;
      ptr_r          <= '0;
      form_mask_r    <= '0;
      headroom_r     <= '0;
      form_depth_r   <= '0;
      form_aw_r      <= '0;
      form_seen_r    <= 1'b0;
      form_open_r    <= 1'b0;
      first_pass_r   <= 1'b0;
      cur_valid_r    <= 1'b0;
      cur_mask_r     <= '0;
      cur_depth_r    <= '0;
      cur_aw_r       <= '0;
      cur_last_r     <= 1'b0;
      next_valid_r   <= 1'b0;
      next_mask_r    <= '0;
      next_depth_r   <= '0;
      next_aw_r      <= '0;
      next_last_r    <= 1'b0;
      first_valid_r  <= 1'b0;
      first_mask_r   <= '0;
      first_depth_r  <= '0;
      first_aw_r     <= '0;
      first_last_r   <= 1'b0;
      empty_r        <= 1'b1;
    end else begin
      run_active_q_r <= i_run_active;

      if (restart) begin
        // New selection or budget, every group is formed again
        sel_q_r       <= i_inst_sel;
        budget_q_r    <= i_toggle_budget;
        empty_r       <= i_inst_sel == '0;
        pending_r     <= i_inst_sel;
        scan_r        <= 1'b0;
        cur_valid_r   <= 1'b0;
        next_valid_r  <= 1'b0;
        first_valid_r <= 1'b0;
        first_pass_r  <= 1'b1;
      end else if (run_end && first_valid_r) begin
        // Run over, the first group is current again for the next start
        pending_r    <= sel_q_r & ~first_mask_r;
        scan_r       <= 1'b0;
        cur_valid_r  <= 1'b1;
        cur_mask_r   <= first_mask_r;
        cur_depth_r  <= first_depth_r;
        cur_aw_r     <= first_aw_r;
        cur_last_r   <= first_last_r;
        next_valid_r <= 1'b0;
        first_pass_r <= 1'b0;
      end else if (run_end) begin
        pending_r    <= sel_q_r;
        scan_r       <= 1'b0;
        cur_valid_r  <= 1'b0;
        next_valid_r <= 1'b0;
        first_pass_r <= 1'b1;
      end else begin
        // Scan
        if (pass_start) begin
          scan_r       <= 1'b1;
          ptr_r        <= '0;
          form_mask_r  <= '0;
          headroom_r   <= budget_q_r;
          form_depth_r <= '0;
          form_aw_r    <= '0;
          form_seen_r  <= 1'b0;
          form_open_r  <= 1'b1;
        end else if (scan_r) begin
          ptr_r        <= ptr_r + 1'b1;
          form_mask_r  <= formed_mask;
          form_depth_r <= formed_depth;
          form_aw_r    <= formed_aw;
          if (take) begin
            headroom_r  <= headroom_r - BUDGET_W'(weight);
            form_seen_r <= 1'b1;
            form_open_r <= fits;
          end
        end

        // Group hand-over
        if (pass_done) begin
          scan_r    <= 1'b0;
          pending_r <= pending_r & ~formed_mask;
          if (first_pass_r) begin
            first_valid_r <= 1'b1;
            first_mask_r  <= formed_mask;
            first_depth_r <= formed_depth;
            first_aw_r    <= formed_aw;
            first_last_r  <= formed_last;
            first_pass_r  <= 1'b0;
          end
        end

        if (pass_done && (!cur_valid_r || pop)) begin
          cur_valid_r <= 1'b1;
          cur_mask_r  <= formed_mask;
          cur_depth_r <= formed_depth;
          cur_aw_r    <= formed_aw;
          cur_last_r  <= formed_last;
        end else if (pass_done) begin
          next_valid_r <= 1'b1;
          next_mask_r  <= formed_mask;
          next_depth_r <= formed_depth;
          next_aw_r    <= formed_aw;
          next_last_r  <= formed_last;
        end else if (pop && next_valid_r) begin
          cur_mask_r   <= next_mask_r;
          cur_depth_r  <= next_depth_r;
          cur_aw_r     <= next_aw_r;
          cur_last_r   <= next_last_r;
          next_valid_r <= 1'b0;
        end else if (pop) begin
          cur_valid_r <= 1'b0;
        end
      end
    end
  end

  // FLAGS
  // The START pulse sets the test mode a cycle ahead of run_active, so the
  // wrapper's registered copy rises two cycles after START.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overweight_r <= '0;
      test_mode_r  <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_INST; i++) begin
        overweight_r[i] <= i_inst_sel[i] && (BUDGET_W'(WEIGHT[i]) > i_toggle_budget);
      end
      test_mode_r <= i_inst_sel & {NUM_INST{i_run_start | i_run_active}};
    end
  end

  // OUTPUTS
  assign o_grp_valid     = cur_valid_r;
  assign o_grp_mask      = cur_mask_r;
  assign o_grp_depth_max = cur_depth_r;
  assign o_grp_aw_max    = cur_aw_r;
  assign o_grp_last      = cur_last_r;
  assign o_grp_empty     = empty_r;
  assign o_overweight    = overweight_r;
  assign o_test_mode     = test_mode_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic int unsigned weight_sum(input logic [NUM_INST-1:0] mask);
    int unsigned sum = 0;
    for (int unsigned i = 0; i < NUM_INST; i++) if (mask[i]) sum += int'(WEIGHT[i]);
    return sum;
  endfunction

  a_group_in_selection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cur_valid_r |-> ((cur_mask_r & ~sel_q_r) == '0) && (cur_mask_r != '0));
  a_groups_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cur_valid_r && next_valid_r) |-> ((cur_mask_r & next_mask_r) == '0));
  a_current_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cur_valid_r |-> ((cur_mask_r & pending_r) == '0));
  a_next_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    next_valid_r |-> ((next_mask_r & pending_r) == '0));
  a_form_from_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scan_r |-> ((form_mask_r & ~pending_r) == '0));
  a_within_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_valid_r |-> (weight_sum(
      cur_mask_r
  ) <= int'(budget_q_r)) || $onehot(
      cur_mask_r
  ));
  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scan_r |-> !next_valid_r);
`endif

endmodule
