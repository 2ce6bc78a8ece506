// Microcode sequencer: run control, instruction execution and the root slot register.
module cmb_sequencer
  import cmb_pkg::*;
#(
    parameter bit HAS_TRANSPARENT = cmb_cfg_pkg::HAS_TRANSPARENT
) (
    input logic i_clk,
    input logic i_rst_n,

    // run control
    input logic                    i_start,
    input logic                    i_abort,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the program source, algorithm, retest and transparent fields of MODE act here.
    input mode_reg_t               i_mode,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    i_retest_en,    // retest allowed in this build
    input logic      [ STEP_W-1:0] i_step_budget,
    input logic                    i_ucode_we,
    input logic      [   PC_W-1:0] i_ucode_addr,
    input logic      [INSTR_W-1:0] i_ucode_wdata,

    // scheduler
    input  logic                             i_grp_valid,
    input  logic [cmb_cfg_pkg::NUM_INST-1:0] i_grp_mask,
    input  logic [              DEPTH_W-1:0] i_grp_depth_max,
    input  logic [                 AW_W-1:0] i_grp_aw_max,
    input  logic                             i_grp_last,
    input  logic                             i_grp_empty,
    output logic                             o_grp_next,
    output logic                             o_run_active,
    output logic                             o_run_start,
    output logic                             o_rewind,         // scheduler back to the first group

    // passes, fail capture and repair
    input  logic i_capture_idle,  // fail capture holds nothing
    output logic o_pass_start,    // START accepted or the retest pass begins
    output logic o_pass_end,      // test pass of a retest run drained
    input  logic i_retest_go,     // repair applied, retest pass may begin
    output logic o_retest_pass,   // the current pass is the retest pass
    output logic o_grp_end,       // the current group has drained

    // ROM run
    input  logic               i_rom_sel_empty,
    input  logic [DEPTH_W-1:0] i_rom_len,
    output logic               o_rom_run,

    // fabric
    output slot_t o_slot,
    input  logic  i_hold,

    // status
    output logic                   o_busy,
    output logic                   o_done_pulse,
    output err_code_e              o_err_code,
    output logic                   o_aborted,
    output logic      [  PC_W-1:0] o_pc,
    output logic      [       2:0] o_stack_depth,
    output logic      [STEP_W-1:0] o_steps
);

  // Results of the last slot are back at the root after this many cycles.
  localparam int unsigned FABRIC_LAT = fabric_levels(cmb_cfg_pkg::NUM_INST);
  localparam int unsigned DRAIN = FABRIC_LAT + WRAP_FLAG_LAT + RETURN_LAT + 1;
  // A transparent group ends with one more slot, the check or close slot.
  localparam int unsigned DRAIN_W = $clog2(DRAIN + 2);
  localparam int unsigned DEPTH_CNT_W = $clog2(LOOP_DEPTH + 1);

  function automatic int unsigned read_lat_max();
    int unsigned lat;
    lat = 0;
    for (int i = 0; i < int'(cmb_cfg_pkg::NUM_INST); i++) begin
      if (int'(cmb_cfg_pkg::INST[i].read_lat) > int'(lat)) begin
        lat = int'(cmb_cfg_pkg::INST[i].read_lat);
      end
    end
    return lat;
  endfunction

  localparam int unsigned GAP = trans_gap(read_lat_max());

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_START,  // issue the clear slot, check the selection
    ST_GROUP,  // wait for the scheduler's group, fetch the entry
    ST_RUN,
    ST_DRAIN,
    ST_ROM,    // ROM sweep, one read slot per address
    ST_RETEST  // test pass over, wait for the repair to be applied
  } state_e;

  // STATE
  state_e                      state_r;
  logic      [    DRAIN_W-1:0] drain_left_r;
  logic                        final_r;  // drain ends the run, not only the group
  err_code_e                   err_code_r;
  logic                        aborted_r;
  logic                        run_start_r;
  logic                        grp_last_r;
  logic                        rom_run_r;
  logic                        retest_r;  // a retest pass is still to come
  logic                        retest_pass_r;
  logic                        pass_start_r;
  logic                        pass_end_r;
  logic                        rewind_r;
  logic      [    DEPTH_W-1:0] rom_left_r;
  logic                        rom_first_r;
  logic      [     STEP_W-1:0] steps_r;
  logic      [     STEP_W-1:0] group_steps_r;
  logic      [     STEP_W-1:0] budget_m1_r;
  logic                        at_budget_r;
  logic      [       PC_W-1:0] pc_r;
  logic                        pause_active_r;
  logic      [    PAUSE_W-1:0] pause_left_r;
  logic      [ ADDR_W_MAX-1:0] len_linear_m1_r;
  logic      [ ADDR_W_MAX-1:0] len_pow_m1_r;
  slot_t                       slot_r;
  logic                        busy_r;
  logic                        run_active_r;
  logic                        rom_run_out_r;
  logic                        grp_end_r;
  logic                        grp_next_r;
  logic                        grp_skip_r;  // first issue cycle of a group change
  logic                        done_pulse_r;

  // TRANSPARENT RUN STATE
  logic                        trans_r;
  logic                        test_pass_r;  // prediction pass over, test pass running
  logic                        mem_state_r;  // memory state s after the last element
  logic                        held_r;  // ABORT held for the end of the test pass
  tmode_e                      end_slot_r;  // check or close slot still to issue

  // UNIT OUTPUTS
  logic                        dec_valid;
  logic      [       PC_W-1:0] dec_pc;
  logic      [    INSTR_W-1:0] dec_instr;
  opcode_e                     dec_opcode;
  logic                        dec_pc_err;
  logic                        dec_illegal;
  logic                        dec_final;
  pattern_e                    dec_first_pat;
  logic                        dec_has_cmp;
  logic                        dec_not_read;
  logic      [            1:0] dec_pol_ok;
  logic                        dec_writes;
  logic                        dec_write_pol;
  logic      [DEPTH_CNT_W-1:0] stack_depth;
  logic                        stack_full;
  logic                        top_bg;
  logic                        top_rep;
  logic                        loop_more;
  logic      [         PC_W:0] body_pc;
  bg_t                         bg;
  logic      [     ITER_W-1:0] iter;
  logic                        elem_active;
  logic                        elem_last;
  slot_t                       elem_slot;

  // EXECUTE DECISION
  logic                        step;
  logic                        no_instance;
  logic                        abort_req;
  logic                        abort;
  logic                        predicting;
  logic                        test_pass;
  logic                        abort_held;
  logic                        close_now;
  logic                        pass_switch;
  logic                        state_boundary;
  tmode_e                      elem_tmode;
  logic                        busy_abort;
  logic                        engine_free;
  logic                        take;
  err_code_e                   take_err;
  logic                        exec;
  logic                        finish_program;
  logic                        redirect;
  logic                        group_accept;
  logic                        drain_done;
  logic                        drain_ok;
  logic                        retest_due;
  logic                        to_retest;
  logic                        run_over;
  logic                        busy_nxt;
  logic                        rom_run_nxt;
  logic      [ ADDR_W_MAX-1:0] elem_len_m1;

  assign step = !i_hold;
  assign no_instance = rom_run_r ? i_rom_sel_empty : i_grp_empty;
  // A run with an empty selection always ends with error 6 alone. An ABORT in its
  // start or drain cycles is accepted and changes nothing, so RA_STATUS.valid stays set.
  assign abort_req = i_abort && !((state_r == ST_START) && no_instance)
                  && !((state_r == ST_DRAIN) && (err_code_r == ERR_NO_INSTANCE));

  // Transparent passes
  assign predicting = trans_r && !test_pass_r;
  assign test_pass = trans_r && test_pass_r && (state_r == ST_RUN);
  assign elem_tmode = !trans_r ? TM_OFF : (test_pass_r ? TM_TEST : TM_PREDICT);

  // An ABORT in a test pass waits until the memory state is 0 between
  // instructions, because stopping with s = 1 would leave words inverted. It
  // cuts a pause, which restores nothing.
  assign abort = abort_req && !test_pass;
  assign abort_held = test_pass && (held_r || abort_req);
  assign close_now = abort_held && !mem_state_r && (!elem_active || (elem_last && step));

  assign busy_abort = abort && (state_r != ST_IDLE);
  assign engine_free = (!elem_active || elem_last)
                    && (!pause_active_r || pause_left_r == '0 || abort_held);
  assign take = (state_r == ST_RUN) && step && !abort && !close_now && dec_valid && engine_free;
  assign state_boundary = (dec_opcode == OPC_BG_BEGIN) || (dec_opcode == OPC_BG_END)
                       || (dec_opcode == OPC_REP_BEGIN) || (dec_opcode == OPC_REP_END)
                       || (dec_opcode == OPC_END);

  // The budget wins over every other error, because the instruction is never executed.
  always_comb begin
    take_err = ERR_NONE;
    if (at_budget_r) begin
      take_err = ERR_STEP_BUDGET;
    end else if (dec_pc_err) begin
      take_err = ERR_PC_RANGE;
    end else if (dec_illegal) begin
      take_err = ERR_ILLEGAL_OPCODE;
    end else if ((dec_opcode == OPC_BG_BEGIN || dec_opcode == OPC_REP_BEGIN) && stack_full) begin
      take_err = ERR_STACK_OVERFLOW;
    end else if ((dec_opcode == OPC_BG_END && !top_bg) || (dec_opcode == OPC_REP_END && !top_rep)) begin
      take_err = ERR_STACK_UNDERFLOW;
    end else if (predicting && dec_opcode == OPC_ELEMENT && dec_not_read) begin
      take_err = ERR_T_FIRST_OP;
    end else if (predicting && dec_opcode == OPC_ELEMENT && !dec_pol_ok[mem_state_r]) begin
      take_err = ERR_T_READ_POL;
    end else if (predicting && state_boundary && mem_state_r) begin
      take_err = ERR_T_STATE;
    end
  end

  assign exec = take && (take_err == ERR_NONE);
  assign finish_program = exec && (dec_opcode == OPC_END) && dec_final;
  // The prediction pass's END starts the test pass of the same group.
  assign pass_switch = finish_program && predicting;
  assign redirect = exec && (dec_opcode == OPC_BG_END || dec_opcode == OPC_REP_END) && loop_more;
  // The scheduler drops the ended group a cycle after the next-group pulse, so
  // the first issue cycle of a group change takes no group. Counting issue
  // cycles, not clock cycles, keeps the slot stream the same under any hold.
  assign group_accept = (state_r == ST_GROUP) && step && !abort && i_grp_valid && !grp_skip_r;
  // The drain also waits for fail capture, so no record outlives its run.
  assign drain_ok = (drain_left_r == '0) && (step || aborted_r) && i_capture_idle;
  assign drain_done = (state_r == ST_DRAIN) && drain_ok;
  // An ABORT in the cycle in which the test pass ends still ends the run.
  assign retest_due = drain_done && final_r && retest_r && !aborted_r && (err_code_r == ERR_NONE);
  assign to_retest = retest_due && !abort;
  assign run_over = drain_done && final_r && !retest_due;

  // Run flags of the next cycle, so that they leave flops
  assign busy_nxt = (state_r == ST_IDLE) ? i_start : !run_over;
  assign rom_run_nxt = (state_r == ST_IDLE) ? (i_mode.src == SRC_ROM_TEST) : rom_run_r;

  // Each view of the decoded word reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  elem_instr_t  dec_elem;
  pause_instr_t dec_pause;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dec_elem    = elem_instr_t'(dec_instr);
  assign dec_pause   = pause_instr_t'(dec_instr);
  assign elem_len_m1 = (dec_elem.mode == AM_LINEAR) ? len_linear_m1_r : len_pow_m1_r;

  // RUN CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ST_IDLE;
      drain_left_r  <= '0;
      final_r       <= 1'b0;
      err_code_r    <= ERR_NONE;
      aborted_r     <= 1'b0;
      run_start_r   <= 1'b0;
      grp_last_r    <= 1'b0;
      rom_run_r     <= 1'b0;
      retest_r      <= 1'b0;
      retest_pass_r <= 1'b0;
      pass_start_r  <= 1'b0;
      pass_end_r    <= 1'b0;
      rewind_r      <= 1'b0;
      rom_left_r    <= '0;
      rom_first_r   <= 1'b0;
      trans_r       <= 1'b0;
      test_pass_r   <= 1'b0;
      end_slot_r    <= TM_OFF;
    end else begin
      run_start_r  <= 1'b0;
      pass_start_r <= 1'b0;
      pass_end_r   <= 1'b0;
      rewind_r     <= 1'b0;

      unique case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r       <= ST_START;
            final_r       <= 1'b0;
            err_code_r    <= ERR_NONE;
            aborted_r     <= 1'b0;
            run_start_r   <= 1'b1;
            pass_start_r  <= 1'b1;
            rom_run_r     <= (i_mode.src == SRC_ROM_TEST);
            retest_r      <= i_retest_en && i_mode.retest && (i_mode.src != SRC_ROM_TEST);
            retest_pass_r <= 1'b0;
            trans_r       <= HAS_TRANSPARENT && i_mode.transparent && (i_mode.src != SRC_ROM_TEST);
            test_pass_r   <= 1'b0;
            end_slot_r    <= TM_OFF;
          end
        end

        ST_START: begin
          if (abort) begin
            state_r      <= ST_DRAIN;
            drain_left_r <= DRAIN_W'(DRAIN);
            final_r      <= 1'b1;
            aborted_r    <= 1'b1;
          end else if (step && no_instance) begin
            state_r      <= ST_DRAIN;
            drain_left_r <= DRAIN_W'(DRAIN);
            final_r      <= 1'b1;
            err_code_r   <= ERR_NO_INSTANCE;
          end else if (rom_run_r && step) begin
            state_r     <= ST_ROM;
            rom_left_r  <= i_rom_len;
            rom_first_r <= 1'b1;
          end else if (step) begin
            state_r <= ST_GROUP;
          end
        end

        ST_GROUP: begin
          if (abort) begin
            state_r      <= ST_DRAIN;
            drain_left_r <= DRAIN_W'(DRAIN);
            final_r      <= 1'b1;
            aborted_r    <= 1'b1;
          end else if (group_accept) begin
            grp_last_r  <= i_grp_last;
            state_r     <= ST_RUN;
            test_pass_r <= 1'b0;
          end
        end

        ST_ROM: begin
          if (abort) begin
            state_r      <= ST_DRAIN;
            drain_left_r <= DRAIN_W'(DRAIN);
            final_r      <= 1'b1;
            aborted_r    <= 1'b1;
          end else if (step) begin
            rom_first_r <= 1'b0;
            rom_left_r  <= rom_left_r - 1'b1;
            if (rom_left_r <= DEPTH_W'(1)) begin
              state_r      <= ST_DRAIN;
              drain_left_r <= DRAIN_W'(DRAIN);
              final_r      <= 1'b1;
            end
          end
        end

        ST_RETEST: begin
          if (abort) begin
            state_r      <= ST_DRAIN;
            drain_left_r <= '0;
            final_r      <= 1'b1;
            aborted_r    <= 1'b1;
            retest_r     <= 1'b0;
          end else if (i_retest_go) begin
            state_r       <= ST_START;
            retest_r      <= 1'b0;
            retest_pass_r <= 1'b1;
            pass_start_r  <= 1'b1;
            rewind_r      <= 1'b1;
          end
        end

        ST_RUN: begin
          if (abort) begin
            state_r      <= ST_DRAIN;
            drain_left_r <= DRAIN_W'(DRAIN);
            final_r      <= 1'b1;
            aborted_r    <= 1'b1;
          end else if (close_now) begin
            state_r      <= ST_DRAIN;
            drain_left_r <= DRAIN_W'(DRAIN + 1);
            final_r      <= 1'b1;
            aborted_r    <= 1'b1;
            end_slot_r   <= TM_CLOSE;
          end else if (take && take_err != ERR_NONE) begin
            state_r      <= ST_DRAIN;
            drain_left_r <= DRAIN_W'(DRAIN);
            final_r      <= 1'b1;
            err_code_r   <= take_err;
          end else if (pass_switch) begin
            test_pass_r <= 1'b1;
          end else if (finish_program) begin
            state_r      <= ST_DRAIN;
            drain_left_r <= trans_r ? DRAIN_W'(DRAIN + 1) : DRAIN_W'(DRAIN);
            final_r      <= grp_last_r;
            end_slot_r   <= trans_r ? TM_CHECK : TM_OFF;
          end
        end

        ST_DRAIN: begin
          if (step) begin
            end_slot_r <= TM_OFF;
          end
          if (to_retest) begin
            state_r    <= ST_RETEST;
            final_r    <= 1'b0;
            pass_end_r <= 1'b1;
          end else if (retest_due) begin
            drain_left_r <= '0;
            aborted_r    <= 1'b1;
            retest_r     <= 1'b0;
          end else if (drain_done && final_r) begin
            // The done pulse leaves a flop, so an ABORT seen here still marks the run.
            state_r   <= ST_IDLE;
            aborted_r <= aborted_r || abort;
          end else if (drain_done && !abort) begin
            state_r <= ST_GROUP;
          end else begin
            // Abort during a group change ends the run after the drain already under way.
            final_r      <= final_r || abort;
            aborted_r    <= aborted_r || abort;
            drain_left_r <= drain_left_r - DRAIN_W'(step && drain_left_r != '0);
          end
        end

        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // GROUP LENGTHS
  always_ff @(posedge i_clk) begin
    if (group_accept) begin
      len_linear_m1_r <= (i_grp_depth_max == '0) ? '0 : ADDR_W_MAX'(i_grp_depth_max - 1'b1);
      len_pow_m1_r    <= (i_grp_aw_max >= AW_W'(ADDR_W_MAX)) ? '1
                       : ADDR_W_MAX'((DEPTH_W'(1) << i_grp_aw_max) - 1'b1);
    end
  end

  // STEP BUDGET
  // Every group starts with the whole budget, so a group's result never depends on
  // how many groups ran before it. The steps output is the total of the run.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r       <= '0;
      group_steps_r <= '0;
      budget_m1_r   <= '0;
      at_budget_r   <= 1'b0;
      pc_r          <= '0;
    end else if (state_r == ST_IDLE && i_start) begin
      steps_r       <= '0;
      group_steps_r <= '0;
      budget_m1_r   <= i_step_budget - 1'b1;
      at_budget_r   <= (i_step_budget == '0);
      pc_r          <= '0;
    end else if (group_accept) begin
      group_steps_r <= '0;
      at_budget_r   <= (budget_m1_r == '1);
    end else if (take) begin
      pc_r <= dec_pc;
      if (exec) begin
        steps_r <= (steps_r == '1) ? steps_r : steps_r + 1'b1;
        // The test pass counts its own steps from 0, as a group does.
        if (pass_switch) begin
          group_steps_r <= '0;
          at_budget_r   <= (budget_m1_r == '1);
        end else begin
          group_steps_r <= group_steps_r + 1'b1;
          at_budget_r   <= (group_steps_r == budget_m1_r);
        end
      end
    end
  end

  // MEMORY STATE AND HELD ABORT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_state_r <= 1'b0;
      held_r      <= 1'b0;
    end else begin
      held_r <= abort_held && !close_now;
      if ((state_r == ST_IDLE && i_start) || group_accept || pass_switch) begin
        mem_state_r <= 1'b0;
      end else if (exec && dec_opcode == OPC_ELEMENT && dec_writes) begin
        mem_state_r <= HAS_TRANSPARENT && dec_write_pol;
      end
    end
  end

  // PAUSE COUNTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pause_active_r <= 1'b0;
      pause_left_r   <= '0;
    end else if (state_r != ST_RUN || abort || abort_held) begin
      pause_active_r <= 1'b0;
    end else if (exec && dec_opcode == OPC_PAUSE && !predicting) begin
      pause_active_r <= 1'b1;
      pause_left_r   <= dec_pause.cycles;
    end else if (step && pause_active_r) begin
      if (pause_left_r == '0) begin
        pause_active_r <= 1'b0;
      end else begin
        pause_left_r <= pause_left_r - 1'b1;
      end
    end
  end

  // ROOT SLOT REGISTER
  slot_t slot_nxt;

  always_comb begin
    slot_nxt = SLOT_IDLE;
    // The retest pass sends its clear slot also under an ABORT, because its pass
    // start has already cleared INST_FAIL and the log, and FAIL_COUNT must agree.
    if (state_r == ST_START && step && (!abort || retest_pass_r)) begin
      slot_nxt.clear = 1'b1;
    end else if (state_r == ST_RUN && step && !abort && elem_active) begin
      slot_nxt = elem_slot;
    end else if (state_r == ST_DRAIN && step && end_slot_r != TM_OFF) begin
      slot_nxt.tmode = end_slot_r;
    end else if (state_r == ST_ROM && step && !abort) begin
      slot_nxt.kind    = OP_READ_NCMP;
      slot_nxt.first   = rom_first_r;
      slot_nxt.advance = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= SLOT_IDLE;
    end else begin
      slot_r <= slot_nxt;
    end
  end

  // RUN FLAGS AND GROUP EVENTS
  // The group end, next group and done pulses come one cycle after the drain.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= 1'b0;
      run_active_r  <= 1'b0;
      rom_run_out_r <= 1'b0;
      grp_end_r     <= 1'b0;
      grp_next_r    <= 1'b0;
      grp_skip_r    <= 1'b0;
      done_pulse_r  <= 1'b0;
    end else begin
      busy_r        <= busy_nxt;
      run_active_r  <= busy_nxt && !rom_run_nxt;
      rom_run_out_r <= busy_nxt && rom_run_nxt;
      grp_end_r     <= drain_done;
      grp_next_r    <= drain_done && !final_r && !abort;
      grp_skip_r    <= (drain_done && !final_r && !abort) || (grp_skip_r && !step);
      done_pulse_r  <= run_over;
    end
  end

  // UNITS
  cmb_seq_fetch u_fetch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_src          (i_mode.src),
      .i_alg          (i_mode.alg),
      .i_run          (state_r == ST_RUN && !abort),
      .i_step         (step),
      .i_restart      (group_accept || pass_switch),
      .i_redirect     (redirect),
      .i_redirect_pc  (body_pc),
      .i_consume      (take),
      .i_ucode_we     (i_ucode_we),
      .i_ucode_addr   (i_ucode_addr),
      .i_ucode_wdata  (i_ucode_wdata),
      .o_dec_valid    (dec_valid),
      .o_dec_pc       (dec_pc),
      .o_dec_instr    (dec_instr),
      .o_dec_opcode   (dec_opcode),
      .o_dec_pc_err   (dec_pc_err),
      .o_dec_illegal  (dec_illegal),
      .o_dec_final    (dec_final),
      .o_dec_first_pat(dec_first_pat),
      .o_dec_has_cmp  (dec_has_cmp),
      .o_dec_not_read (dec_not_read),
      .o_dec_pol_ok   (dec_pol_ok),
      .o_dec_writes   (dec_writes),
      .o_dec_write_pol(dec_write_pol)
  );

  cmb_seq_loop u_loop (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run_init  (state_r == ST_IDLE && i_start),
      .i_group_init(group_accept || pass_switch),
      .i_exec      (exec),
      .i_opcode    (dec_opcode),
      .i_instr     (dec_instr),
      .i_pc        (dec_pc),
      .i_first_pat (dec_first_pat),
      .o_depth     (stack_depth),
      .o_full      (stack_full),
      .o_top_bg    (top_bg),
      .o_top_rep   (top_rep),
      .o_more      (loop_more),
      .o_body_pc   (body_pc),
      .o_bg        (bg),
      .o_iter      (iter)
  );

  // An element without a compare read issues nothing in a prediction pass.
  cmb_seq_elem #(
      .TRANSPARENT(HAS_TRANSPARENT),
      .GAP        (GAP)
  ) u_elem (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_kill  (busy_abort),
      .i_step  (step),
      .i_load  (exec && dec_opcode == OPC_ELEMENT && (!predicting || dec_has_cmp)),
      .i_instr (dec_instr),
      .i_pc    (dec_pc),
      .i_len_m1(elem_len_m1),
      .i_tmode (elem_tmode),
      .i_bg    (bg),
      .i_iter  (iter),
      .o_active(elem_active),
      .o_last  (elem_last),
      .o_slot  (elem_slot)
  );

  // OUTPUTS
  assign o_slot        = slot_r;
  assign o_busy        = busy_r;
  assign o_run_active  = run_active_r;
  assign o_run_start   = run_start_r;
  assign o_rewind      = rewind_r;
  assign o_pass_start  = pass_start_r;
  assign o_pass_end    = pass_end_r;
  assign o_retest_pass = retest_pass_r;
  assign o_grp_end     = grp_end_r;
  assign o_rom_run     = rom_run_out_r;
  assign o_done_pulse  = done_pulse_r;
  assign o_grp_next    = grp_next_r;
  assign o_err_code    = err_code_r;
  assign o_aborted     = aborted_r;
  assign o_pc          = pc_r;
  assign o_stack_depth = 3'(stack_depth);
  assign o_steps       = steps_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_hold_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |=> o_slot == SLOT_IDLE)
  else $error("slot issued while held");

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy |=> o_slot == SLOT_IDLE)
  else $error("slot issued while idle");

  a_no_start_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> !i_start)
  else $error("start offered while busy");

  a_status_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy && !i_start |=> $stable(
      o_err_code
  ) && $stable(
      o_aborted
  ) && $stable(
      o_steps
  ))
  else $error("run status changed while idle");

  a_done_ends_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_pulse |-> !o_busy && !i_start)
  else $error("busy or started in the done cycle");

  a_run_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (o_busy == (state_r != ST_IDLE)) && (o_run_active == (o_busy && !rom_run_r)) &&
      (o_rom_run == (o_busy && rom_run_r)))
  else $error("run flags differ from the state");

  a_no_stale_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grp_next |-> !group_accept)
  else $error("group taken in the cycle the scheduler drops it");

  a_group_events_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_grp_next || o_done_pulse) |-> o_grp_end)
  else $error("next group or done without a group end");

  a_rom_slots_in_rom_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_ROM |-> rom_run_r)
  else $error("ROM sweep outside a ROM run");

  a_retest_after_test_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pass_end |-> !retest_pass_r)
  else $error("second retest requested");

  a_done_or_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done_pulse && o_grp_next))
  else $error("done and next group together");

  a_group_members :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_accept |-> (i_grp_mask != '0))
  else $error("scheduler offered an empty group");

  a_error_ends_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_DRAIN |-> !elem_active && !pause_active_r)
  else $error("element or pause alive in the drain");

  a_no_ucode_write_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ucode_we |-> !o_busy)
  else $error("microcode written while busy");

  a_no_instance_not_aborted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_pulse && o_err_code == ERR_NO_INSTANCE |-> !o_aborted)
  else $error("run ended with error 6 and aborted");

  if (!HAS_TRANSPARENT) begin : g_no_transparent_check
    a_transparent_option :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !trans_r)
    else $error("transparent run in a build without the option");
  end

  a_tmode_in_transparent_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_nxt.tmode != TM_OFF |-> trans_r)
  else $error("pass marked on a slot of a normal run");

  a_predict_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot.tmode == TM_PREDICT |-> o_slot.kind == OP_READ)
  else $error("prediction pass issued other than a compare read");

  a_end_slot_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot.tmode == TM_CHECK || o_slot.tmode == TM_CLOSE |->
      o_slot.kind == OP_IDLE && !o_slot.first && !o_slot.advance && !o_slot.clear)
  else $error("check or close slot carries an operation");

  a_close_aborted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_nxt.tmode == TM_CLOSE |-> aborted_r)
  else $error("close slot without an abort");

  a_held_in_test_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> test_pass)
  else $error("ABORT held outside a test pass");

  a_held_no_pause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> !pause_active_r)
  else $error("pause runs on under a held ABORT");

  a_no_test_pass_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && trans_r && test_pass_r |-> take_err == ERR_NONE)
  else $error("error %0d in a test pass", take_err);

  a_pass_switch_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass_switch |=> !o_grp_end && !o_grp_next && !o_pass_start && !o_done_pulse)
  else $error("pass switch seen as a group event");

  // The test pass replays the prediction pass, so it ends on the same step count.
  logic [STEP_W-1:0] predict_steps_r;

  always_ff @(posedge i_clk) begin
    if (pass_switch) begin
      predict_steps_r <= group_steps_r;
    end
  end

  a_test_pass_replays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    finish_program && trans_r && test_pass_r |-> group_steps_r == predict_steps_r)
  else $error("test pass took %0d steps, prediction pass %0d", group_steps_r, predict_steps_r);

  a_steps_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (steps_r == '1) && !(state_r == ST_IDLE && i_start) |=> (steps_r == '1))
  else $error("STEPS wrapped");
`endif

endmodule
