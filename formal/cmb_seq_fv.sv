// Proof wrapper of the sequencer's step budget and error endings: no run outlives its budget or error.
module cmb_seq_fv
  import cmb_pkg::*;
#(
    parameter int unsigned STIM_W = 64
) (
    input  logic              i_clk,
    input  logic [STIM_W-1:0] i_stim,
    output logic [       6:0] o_events
);

  localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST;
  localparam int unsigned FABRIC_LAT = fabric_levels(NUM_INST);
  localparam int unsigned DRAIN = FABRIC_LAT + WRAP_FLAG_LAT + RETURN_LAT + 1;
  localparam int unsigned BUDGET_FREE_W = 3;  // step budgets 0 to 7
  localparam int unsigned COUNT_W = 5;  // holds the budget plus one, and the drain plus one
  localparam int unsigned FETCH_GAP = 2;  // idle slots between two instructions, as specified
  localparam int unsigned ROM_LAST = 54;  // END of the last built-in algorithm

  // FREE INPUTS
  // Bits are combined only to bias the random bench toward rare resets and
  // aborts and toward runs that end. Every input sequence stays reachable for
  // the proof. The program, the budget, group lengths and the ROM length are
  // small, and so are the counts of loops, pauses and hammer writes below.
  logic                          rst_n;
  logic                          start_pick;
  logic                          abort_pick;
  logic                          hold;
  logic                          capture_idle;
  mode_reg_t                     mode_in;
  logic      [BUDGET_FREE_W-1:0] budget_in;
  logic                          grp_valid;
  logic      [     NUM_INST-1:0] grp_mask;
  logic      [              1:0] grp_depth_in;
  logic      [              1:0] grp_aw_in;
  logic                          grp_last;
  logic                          grp_empty_in;
  logic                          retest_en;
  logic                          retest_go;
  logic                          rom_sel_empty_in;
  logic      [              1:0] rom_len_in;
  logic                          ucode_pick;

  assign rst_n            = |i_stim[7:0];
  assign start_pick       = i_stim[8];
  assign abort_pick       = &i_stim[15:9];
  assign hold             = &i_stim[18:16];
  assign capture_idle     = |i_stim[20:19];
  assign budget_in        = i_stim[23:21];
  assign grp_valid        = i_stim[24];
  assign grp_mask         = NUM_INST'(i_stim[26:25]) | NUM_INST'(1);
  assign grp_depth_in     = i_stim[28:27];
  assign grp_aw_in        = i_stim[30:29];
  assign grp_last         = i_stim[31] | i_stim[32];
  assign grp_empty_in     = &i_stim[35:33];
  assign retest_en        = i_stim[36];
  assign retest_go        = i_stim[37];
  assign rom_sel_empty_in = &i_stim[40:38];
  assign rom_len_in       = i_stim[42:41];
  assign ucode_pick       = i_stim[43];

  // The register file refuses a transparent START with retest or a ROM run.
  always_comb begin
    mode_in             = '0;
    mode_in.src         = prog_src_e'(i_stim[45:44] & {1'b1, !i_stim[46]});
    mode_in.alg         = i_stim[57] ? ALG_TRANS_MARCH_CM : builtin_alg_e'({1'b0, i_stim[48:47]});
    mode_in.retest      = i_stim[49] && !i_stim[56];
    mode_in.transparent = i_stim[56] && (mode_in.src != SRC_ROM_TEST);
  end

  // REGISTER FILE SIDE
  // START only while idle, ABORT only while busy, and MODE, STEP_BUDGET, the
  // selections and the ROM length held during a run, as the register file and
  // the scheduler keep them. Microcode is written only while idle. The register
  // file still reads busy in the done pulse's cycle.
  logic                          busy;
  logic                          done_pulse;
  logic                          start;
  logic                          abort;
  mode_reg_t                     mode_r;
  logic      [BUDGET_FREE_W-1:0] budget_r;
  logic      [       STEP_W-1:0] step_budget;
  logic                          grp_empty_r;
  logic                          rom_sel_empty_r;
  logic      [              1:0] rom_len_r;
  logic                          ucode_we;
  logic      [         PC_W-1:0] ucode_addr;
  logic      [      INSTR_W-1:0] ucode_wdata;

  assign start = start_pick && !busy && !done_pulse;
  assign abort = abort_pick && busy;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      mode_r          <= '0;
      budget_r        <= '0;
      grp_empty_r     <= 1'b0;
      rom_sel_empty_r <= 1'b0;
      rom_len_r       <= '0;
    end else if (!busy && !start) begin
      mode_r          <= mode_in;
      budget_r        <= budget_in;
      grp_empty_r     <= grp_empty_in;
      rom_sel_empty_r <= rom_sel_empty_in;
      rom_len_r       <= rom_len_in;
    end
  end

  assign step_budget = STEP_W'(budget_r);

  // Programs are loaded in the bench only. The proof's store returns any word.
  assign ucode_we    = ucode_pick && !busy && !start;
  assign ucode_addr  = i_stim[55:50];
  assign ucode_wdata = small_instr({i_stim[63:60] & {!i_stim[59], 3'b111}, i_stim[43:0]});

  // Loop, pause and hammer counts cut to the low bits
  function automatic logic [INSTR_W-1:0] small_instr(input logic [INSTR_W-1:0] word);
    logic [INSTR_W-1:0] cut;
    cut = word;
    unique case (opcode_e'(word[INSTR_W-1-:OPCODE_W]))
      OPC_ELEMENT:   cut[32:26] = '0;
      OPC_BG_BEGIN:  cut[35:29] = '0;
      OPC_REP_BEGIN: cut[43:30] = '0;
      OPC_PAUSE:     cut[31:2] = '0;
      default:       ;
    endcase
    return cut;
  endfunction

  // DUT
  // The retest hand-over, the ROM and the scheduler are free inputs, with a
  // group of at least one member and lengths of 0 to 3.
  slot_t                  slot;
  err_code_e              err_code;
  logic                   aborted;
  logic      [STEP_W-1:0] steps;

  /* verilator lint_off PINCONNECTEMPTY */
  cmb_sequencer u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_abort        (abort),
      .i_mode         (mode_r),
      .i_retest_en    (retest_en),
      .i_step_budget  (step_budget),
      .i_ucode_we     (ucode_we),
      .i_ucode_addr   (ucode_addr),
      .i_ucode_wdata  (ucode_wdata),
      .i_grp_valid    (grp_valid),
      .i_grp_mask     (grp_mask),
      .i_grp_depth_max(DEPTH_W'(grp_depth_in)),
      .i_grp_aw_max   (AW_W'(grp_aw_in)),
      .i_grp_last     (grp_last),
      .i_grp_empty    (grp_empty_r),
      .o_grp_next     (),
      .o_run_active   (),
      .o_run_start    (),
      .o_rewind       (),
      .i_capture_idle (capture_idle),
      .o_pass_start   (),
      .o_pass_end     (),
      .i_retest_go    (retest_go),
      .o_retest_pass  (),
      .o_grp_end      (),
      .i_rom_sel_empty(rom_sel_empty_r),
      .i_rom_len      (DEPTH_W'(rom_len_r)),
      .o_rom_run      (),
      .o_slot         (slot),
      .i_hold         (hold),
      .o_busy         (busy),
      .o_done_pulse   (done_pulse),
      .o_err_code     (err_code),
      .o_aborted      (aborted),
      .o_pc           (),
      .o_stack_depth  (),
      .o_steps        (steps)
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifdef FORMAL
  // Small counts, as the bench loads them. The word of the store is cut, not
  // the read register, because a constraint on an input keeps PDR fast.
  always_comb begin
    assume (u_seq.u_fetch.u_ucode.any_word == small_instr(u_seq.u_fetch.u_ucode.any_word));
  end

`ifdef REPLAY
  // The replay proof runs without hold, ABORT and capture waits, with
  // elements of one address, so that its depth holds more instructions.
  always_comb begin
    assume (!hold && capture_idle && !abort_pick && grp_valid);
    assume ((grp_depth_in <= 2'd1) && (grp_aw_in == 2'd0));
  end

  localparam int unsigned KEPT = 8;  // store words of the replay proof

  always_comb begin
    for (int i = 0; i < KEPT; i++) begin
      assume (u_seq.u_fetch.u_ucode.kept_r[i] == small_instr(u_seq.u_fetch.u_ucode.kept_r[i]));
    end
  end
`endif
`endif

  // DESIGN SIGNALS
  // The instruction offered for execution, and whether it is taken, executed
  // or refused with an error, are read from the sequencer's decode stage.
  logic                    take;
  logic                    exec;
  logic                    group_start;
  logic                    engine_free;
  logic                    running;
  err_code_e               take_err;
  logic                    pc_err;
  logic      [INSTR_W-1:0] instr;

  assign take        = u_seq.take;
  assign exec        = u_seq.exec;
  assign group_start = u_seq.group_accept;
  assign engine_free = u_seq.engine_free;
  assign running     = u_seq.u_fetch.i_run;  // executing a group, no abort
  assign take_err    = u_seq.take_err;
  assign pc_err      = u_seq.dec_pc_err;
  assign instr       = u_seq.dec_instr;

  // TRANSPARENT RUN GHOST
  // The passes and the memory state s as the harness follows them from the
  // instructions executed, and the ABORT, issue and end slot of each pass.
  logic            program_end;
  logic            predict_end;
  logic            test_end;
  logic            trans_run_r;
  logic            test_pass_r;  // prediction END executed
  logic            test_running_r;  // test pass END not yet executed
  logic            mem_state_r;
  logic            entry_due_r;
  logic            predict_slot_r;  // slot of this cycle left in a prediction pass
  logic            test_slot_r;
  logic            test_issued_r;  // test pass issued a slot and no end slot yet
  logic            pass_ended_r;  // end slot out, group not yet changed
  logic            test_element_r;  // element of a test pass still owes a slot
  logic            abort_in_test_r;
  logic            abort_stop_r;
  logic            held;  // ABORT accepted in this test pass
  logic            held_at_rest_r;  // held with s = 0 and no element in the cycle before
  logic [PC_W-1:0] entry;
  logic            entry_ok;
  logic            rules_ok;
  logic            test_clean;

  // In the built-in set only the END of the last algorithm ends a pass.
  assign program_end = exec && (instr[INSTR_W-1-:OPCODE_W] == OPC_END)
                    && ((mode_r.src != SRC_BUILTIN_SET) || (u_seq.dec_pc == PC_W'(ROM_LAST)));
  assign predict_end = program_end && trans_run_r && !test_pass_r;
  assign test_end = program_end && test_running_r;
  assign held = abort_in_test_r || (abort && test_running_r);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      trans_run_r     <= 1'b0;
      test_pass_r     <= 1'b0;
      test_running_r  <= 1'b0;
      mem_state_r     <= 1'b0;
      entry_due_r     <= 1'b0;
      predict_slot_r  <= 1'b0;
      test_slot_r     <= 1'b0;
      test_issued_r   <= 1'b0;
      pass_ended_r    <= 1'b0;
      test_element_r  <= 1'b0;
      abort_in_test_r <= 1'b0;
      abort_stop_r    <= 1'b0;
      held_at_rest_r  <= 1'b0;
    end else begin
      entry_due_r    <= group_start || predict_end;
      held_at_rest_r <= held && test_running_r && !mem_state_r && !u_seq.elem_active && !aborted;
      predict_slot_r <= trans_run_r && !test_pass_r;
      test_slot_r    <= test_running_r;
      test_element_r <= u_seq.elem_active && test_running_r && !(u_seq.elem_last && !hold);

      if (start) begin
        trans_run_r <= mode_r.transparent;
      end

      if (start || group_start) begin
        test_pass_r    <= 1'b0;
        test_running_r <= 1'b0;
        mem_state_r    <= 1'b0;
      end else if (predict_end) begin
        test_pass_r    <= 1'b1;
        test_running_r <= 1'b1;
        mem_state_r    <= 1'b0;
      end else if (test_end) begin
        test_running_r <= 1'b0;
      end else if (exec && (instr[INSTR_W-1-:OPCODE_W] == OPC_ELEMENT)) begin
        mem_state_r <= state_after(instr, mem_state_r);
      end

      if (slot.tmode == TM_CHECK || slot.tmode == TM_CLOSE) begin
        test_issued_r <= 1'b0;
      end else if (test_slot_r && (slot.kind != OP_IDLE)) begin
        test_issued_r <= 1'b1;
      end

      if (start || group_start) begin
        pass_ended_r <= 1'b0;
      end else if (slot.tmode == TM_CHECK || slot.tmode == TM_CLOSE) begin
        pass_ended_r <= 1'b1;
      end

      if (start) begin
        abort_in_test_r <= 1'b0;
        abort_stop_r    <= 1'b0;
      end else if (abort) begin
        abort_in_test_r <= abort_in_test_r || test_running_r;
        abort_stop_r    <= abort_stop_r || !test_running_r;
      end
    end
  end

  // Entry point of the program source, as the ROM table places the algorithms
  always_comb begin
    entry = '0;
    if (mode_r.src == SRC_BUILTIN_ONE) begin
      unique case (mode_r.alg)
        ALG_MARCH_RAW:      entry = PC_W'(7);
        ALG_CHECKER:        entry = PC_W'(14);
        ALG_ADDR_DEC:       entry = PC_W'(21);
        ALG_TRANS_MARCH_CM: entry = PC_W'(1);
        default:            entry = '0;
      endcase
    end
  end

  // A group and a test pass start with the fetch at the entry, an empty loop
  // stack, the seeded LFSR, solid background, step count 0 and s = 0.
  assign entry_ok = (u_seq.u_fetch.f_pc_r == {1'b0, entry}) && u_seq.u_fetch.f_valid_r
                 && !u_seq.u_fetch.dec_valid_r
                 && (u_seq.u_loop.depth_r == '0) && (u_seq.u_loop.lfsr_r == LFSR_SEED)
                 && (u_seq.u_loop.pattern_r == PAT_SOLID) && (u_seq.u_loop.walk_r == '0)
                 && (u_seq.u_loop.iter_r == '0)
                 && (u_seq.group_steps_r == '0) && (u_seq.at_budget_r == (step_budget == '0))
                 && !u_seq.mem_state_r && !u_seq.elem_active && !u_seq.pause_active_r;

  assign rules_ok = instr_rules_ok(instr, mem_state_r);
  assign test_clean = (take_err == ERR_NONE) && rules_ok;

  // Program rules 7 to 9 on one instruction, entered with state s
  function automatic logic instr_rules_ok(input logic [INSTR_W-1:0] word, input logic state);
    elem_instr_t as_elem;
    logic        ok;
    logic        seen;
    logic        s;
    as_elem = elem_instr_t'(word);
    ok      = 1'b1;
    seen    = 1'b0;
    s       = state;
    unique case (word[INSTR_W-1-:OPCODE_W])
      OPC_ELEMENT: begin
        for (int j = 0; j < MAX_OPS; j++) begin
          if ((OP_IDX_W'(j) <= as_elem.last_op) && (as_elem.ops[j].kind != OP_IDLE)) begin
            if (as_elem.ops[j].kind == OP_WRITE) begin
              ok = ok && seen;
              s  = as_elem.ops[j].pol;
            end else begin
              ok = ok && (as_elem.ops[j].pol == s);
            end
            seen = 1'b1;
          end
        end
      end
      OPC_PAUSE: ;
      default:   ok = !state;
    endcase
    return ok;
  endfunction

  function automatic logic compares(input logic [INSTR_W-1:0] word);
    elem_instr_t as_elem;
    logic        found;
    as_elem = elem_instr_t'(word);
    found   = 1'b0;
    for (int j = 0; j < MAX_OPS; j++) begin
      found = found || ((OP_IDX_W'(j) <= as_elem.last_op) && (as_elem.ops[j].kind == OP_READ));
    end
    return found;
  endfunction

  function automatic logic state_after(input logic [INSTR_W-1:0] word, input logic state);
    elem_instr_t as_elem;
    logic        s;
    as_elem = elem_instr_t'(word);
    s       = state;
    for (int j = 0; j < MAX_OPS; j++) begin
      if ((OP_IDX_W'(j) <= as_elem.last_op) && (as_elem.ops[j].kind == OP_WRITE)) begin
        s = as_elem.ops[j].pol;
      end
    end
    return s;
  endfunction

  // GHOST
  // Illegal words as the opcode table defines them, instructions executed in
  // the group or test pass, the error of the run once one is taken, whether
  // the run has an empty selection, the counted cycles of its drain (not
  // held, fail capture idle), the cycles since the last instruction in which
  // the run issued nothing although no element or pause was left, and whether
  // STEPS was at all ones with no START in the cycle before.
  logic                    illegal;
  logic      [COUNT_W-1:0] group_exec_r;
  logic                    at_budget;
  logic                    error_taken;
  logic                    error_drain_r;
  logic                    error_issue_r;  // a slot may still leave in the first drain cycle
  err_code_e               error_code_r;
  logic                    empty_run_r;
  logic      [COUNT_W-1:0] drain_count_r;
  logic      [        1:0] wait_count_r;
  logic                    waiting;
  logic                    steps_full_r;

  always_comb begin
    elem_instr_t as_elem;
    bg_instr_t   as_bg;
    as_elem = elem_instr_t'(instr);
    as_bg = bg_instr_t'(instr);
    illegal = (instr[INSTR_W-1-:OPCODE_W] >= 4'h7)
           || ((instr[INSTR_W-1-:OPCODE_W] == 4'h1) && (as_elem.mode == AM_RESERVED))
           || ((instr[INSTR_W-1-:OPCODE_W] == 4'h2) && (as_bg.pat_mask == '0));
  end

  assign at_budget   = (STEP_W'(group_exec_r) == step_budget);
  assign error_taken = take && !abort && (take_err != ERR_NONE);
  assign waiting     = running && !hold && !abort && engine_free && !take;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      group_exec_r  <= '0;
      error_drain_r <= 1'b0;
      error_issue_r <= 1'b0;
      error_code_r  <= ERR_NONE;
      empty_run_r   <= 1'b0;
      drain_count_r <= '0;
      wait_count_r  <= '0;
    end else begin
      if (start || group_start || predict_end) begin
        group_exec_r <= '0;
      end else if (exec && (group_exec_r != '1)) begin
        group_exec_r <= group_exec_r + 1'b1;
      end

      if (start) begin
        empty_run_r <= (mode_r.src == SRC_ROM_TEST) ? rom_sel_empty_r : grp_empty_r;
      end

      error_issue_r <= error_taken;
      if (start || done_pulse) begin
        error_drain_r <= 1'b0;
        drain_count_r <= '0;
      end else if (error_taken) begin
        error_drain_r <= 1'b1;
        error_code_r  <= take_err;
      end else if (error_drain_r && !hold && capture_idle && (drain_count_r != '1)) begin
        drain_count_r <= drain_count_r + 1'b1;
      end

      if (!running || take || abort) begin
        wait_count_r <= '0;
      end else if (waiting && (wait_count_r != '1)) begin
        wait_count_r <= wait_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) steps_full_r <= rst_n && !start && (steps == '1);

  // DESIGN STATE
  // The prove task is a k-induction, so every relation between the ghost and
  // the sequencer that the properties rest on is stated below and proved as a
  // property of its own.

  // Run control states
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_START = 3'd1;
  localparam logic [2:0] STATE_GROUP = 3'd2;
  localparam logic [2:0] STATE_RUN = 3'd3;
  localparam logic [2:0] STATE_DRAIN = 3'd4;
  localparam logic [2:0] STATE_ROM = 3'd5;
  localparam logic [2:0] STATE_RETEST = 3'd6;

  logic [2:0] state;

  assign state = u_seq.state_r;

  // Executed count and budget registers
  logic budget_ok;

  assign budget_ok = (u_seq.budget_m1_r == step_budget - 1'b1)
                  && (u_seq.group_steps_r == STEP_W'(group_exec_r))
                  && (u_seq.at_budget_r == (u_seq.group_steps_r == step_budget));

  // Run flags and state register
  logic flags_ok;

  assign flags_ok = (busy == (state != STATE_IDLE)) && (!done_pulse || !busy);

  // Run kind, pass and legal MODE
  logic run_ok;

  assign run_ok = (trans_run_r == u_seq.trans_r) && (test_pass_r == u_seq.test_pass_r)
               && (!mode_r.transparent || (mode_r.src != SRC_ROM_TEST))
               && !(mode_r.transparent && mode_r.retest) && !(u_seq.trans_r && u_seq.retest_r)
               && !(u_seq.trans_r && u_seq.rom_run_r) && ((state != STATE_RETEST) || u_seq.retest_r)
               && ((state != STATE_ROM) || u_seq.rom_run_r) && !(u_seq.retest_r && u_seq.rom_run_r)
               && (u_seq.trans_r || (!u_seq.test_pass_r && (slot.tmode == TM_OFF)))
               && (mode_r.alg <= ALG_TRANS_MARCH_CM)
               && (state <= STATE_RETEST);

  // Decode register and its word
  logic decode_ok;

  always_comb begin
    logic is_element;
    logic is_end;
    logic rules_ok_0;  // entered with s = 0
    logic rules_ok_1;
    logic after_0;
    logic after_1;
    logic has_compare;
    is_element = (instr[INSTR_W-1-:OPCODE_W] == OPC_ELEMENT);
    is_end = (instr[INSTR_W-1-:OPCODE_W] == OPC_END);
    rules_ok_0 = instr_rules_ok(instr, 1'b0);
    rules_ok_1 = instr_rules_ok(instr, 1'b1);
    after_0 = state_after(instr, 1'b0);
    after_1 = state_after(instr, 1'b1);
    has_compare = compares(instr);
    decode_ok = ((state == STATE_RUN) || (state == STATE_DRAIN))
             && (u_seq.dec_opcode == opcode_e'(instr[INSTR_W-1-:OPCODE_W]))
             && (u_seq.dec_illegal == illegal) && (u_seq.dec_has_cmp == has_compare)
             && (!is_element || (((!u_seq.dec_not_read && u_seq.dec_pol_ok[0]) == rules_ok_0)
             && ((!u_seq.dec_not_read && u_seq.dec_pol_ok[1]) == rules_ok_1)))
             && (after_0 == (u_seq.dec_writes && u_seq.dec_write_pol))
             && (after_1 == (!u_seq.dec_writes || u_seq.dec_write_pol))
             && (pc_err || (u_seq.dec_final == (is_end && ((mode_r.src != SRC_BUILTIN_SET)
             || (u_seq.dec_pc == PC_W'(ROM_LAST))))));
    decode_ok = decode_ok || !u_seq.dec_valid;
  end

  // Element, pause and memory state
  logic engine_ok;

  assign engine_ok = ((state == STATE_RUN) || (!u_seq.elem_active && !u_seq.pause_active_r))
                  && (!u_seq.elem_active || (u_seq.u_elem.tmode_r == u_seq.elem_tmode))
                  && (mem_state_r == u_seq.mem_state_r);

  // A test pass ends with its END, which leaves the check slot to issue, or
  // with a close under a held ABORT, which ends the run aborted.
  logic in_test;
  logic pass_ok;
  logic end_slot_ok;
  logic issued_ok;

  assign in_test = (state == STATE_RUN) && u_seq.trans_r && u_seq.test_pass_r;

  assign pass_ok = (in_test ? test_running_r
                  : (!test_running_r
                  || (aborted && (((state == STATE_DRAIN) && u_seq.final_r) || (state == STATE_IDLE)))))
                && (u_seq.held_r == (abort_in_test_r && (state == STATE_RUN)))
                && (!u_seq.held_r || in_test)
                && (!abort_in_test_r || (state == STATE_RUN) || (state == STATE_IDLE)
                  || ((state == STATE_DRAIN) && u_seq.final_r && aborted));

  assign end_slot_ok = (u_seq.end_slot_r == TM_OFF)
                    || ((state == STATE_DRAIN) && (32'(u_seq.drain_left_r) == DRAIN + 1)
                    && u_seq.trans_r && u_seq.test_pass_r
                    && (((u_seq.end_slot_r == TM_CHECK) && !abort_in_test_r
                    && !test_running_r)
                    || ((u_seq.end_slot_r == TM_CLOSE) && u_seq.final_r && aborted && abort_in_test_r
                    && !mem_state_r)));

  assign issued_ok = (!test_issued_r || ((state == STATE_RUN) && test_running_r)
                      || ((state == STATE_DRAIN) && ((u_seq.end_slot_r != TM_OFF)
                      || (((slot.tmode == TM_CHECK) || (slot.tmode == TM_CLOSE))
                      && (32'(u_seq.drain_left_r) == DRAIN)))))
                  && (!pass_ended_r || (u_seq.trans_r && ((state == STATE_IDLE)
                      || (state == STATE_GROUP) || (state == STATE_DRAIN))));

  // A run with an empty selection goes from its start cycles straight to
  // the drain of error 6.
  logic empty_ok;

  assign empty_ok = (!busy || ((u_seq.rom_run_r == (mode_r.src == SRC_ROM_TEST))
                   && (empty_run_r == u_seq.no_instance)))
                 && ((err_code != ERR_NO_INSTANCE) || empty_run_r)
                 && (!empty_run_r || ((state == STATE_START) && (err_code == ERR_NONE) && !aborted)
                   || ((state == STATE_DRAIN) && u_seq.final_r && (u_seq.end_slot_r == TM_OFF)
                   && (err_code == ERR_NO_INSTANCE) && !aborted)
                   || ((state == STATE_IDLE) && (err_code == ERR_NO_INSTANCE) && !aborted));

  // An ABORT outside a test pass ends the run, except in the start cycles of
  // an empty selection, which end it with error 6.
  logic abort_ok;

  assign abort_ok = !abort_stop_r || (state == STATE_IDLE)
                 || ((state == STATE_DRAIN) && u_seq.final_r
                 && (aborted || (err_code == ERR_NO_INSTANCE)))
                 || ((state == STATE_START) && u_seq.no_instance);

  // Issue order of a prediction pass element
  logic predict_ok;

  always_comb begin
    predict_ok = (u_seq.u_elem.op.kind == OP_READ) && !u_seq.u_elem.gap_r
              && (u_seq.u_elem.next_gap_r == '0)
              && (u_seq.u_elem.elem_r.ops[u_seq.u_elem.first_op_r].kind == OP_READ)
              && (u_seq.u_elem.op_idx_r <= u_seq.u_elem.last_op_r)
              && (u_seq.u_elem.first_op_r <= u_seq.u_elem.last_op_r);
    for (int j = 0; j < MAX_OPS; j++) begin
      if (OP_IDX_W'(j) < u_seq.u_elem.last_op_r) begin
        predict_ok = predict_ok
                  && (u_seq.u_elem.elem_r.ops[u_seq.u_elem.next_op_r[j]].kind == OP_READ)
                  && (u_seq.u_elem.next_op_r[j] <= u_seq.u_elem.last_op_r);
      end
    end
    predict_ok = predict_ok || !u_seq.elem_active || (u_seq.u_elem.tmode_r != TM_PREDICT);
  end

  // The fetch stage is full through every group, so the decode register
  // waits at most one cycle. A close under a held ABORT adds the second.
  logic fetch_ok;

  assign fetch_ok = (state != STATE_RUN)
                 || (u_seq.u_fetch.f_valid_r && (wait_count_r <= 2'd1)
                 && ((wait_count_r == 2'd0) || u_seq.u_fetch.dec_valid_r));

  // Error drain and its counted cycles
  logic error_ok;

  assign error_ok = (!error_drain_r && (drain_count_r == '0))
                 || ((err_code == error_code_r) && (error_code_r != ERR_NONE)
                 && (((state == STATE_DRAIN) && u_seq.final_r && (u_seq.end_slot_r == TM_OFF)
                 && (32'(drain_count_r) + 32'(u_seq.drain_left_r) <= DRAIN))
                 || ((state == STATE_IDLE) && done_pulse && (32'(drain_count_r) <= DRAIN + 1))));

  // Activity seen by the bench
  assign o_events = {
    done_pulse && (err_code >= ERR_T_FIRST_OP),
    done_pulse && trans_run_r && test_pass_r && aborted,
    done_pulse && trans_run_r && test_pass_r && !aborted,
    done_pulse && (err_code == ERR_ILLEGAL_OPCODE),
    done_pulse && (err_code == ERR_STEP_BUDGET),
    done_pulse && empty_run_r,
    done_pulse && aborted
  };

  // PROPERTIES, PROOF FORM
  // Immediate assertions and single-expression properties for SymbiYosys.
  // The replay proof checks its own property alone.
`ifdef REPLAY
  a_test_pass_clean_f :
  assert property (@(posedge i_clk) !rst_n || !take || !test_running_r || test_clean);
`else
  a_within_budget_f :
  assert property (@(posedge i_clk) !rst_n || !busy || (STEP_W'(group_exec_r) <= step_budget));

  a_budget_error_f :
  assert property (@(posedge i_clk)
    !rst_n || !take || abort || !at_budget || (take_err == ERR_STEP_BUDGET));

  a_illegal_error_f :
  assert property (@(posedge i_clk) !rst_n || !take || abort || at_budget || pc_err || !illegal
    || (take_err == ERR_ILLEGAL_OPCODE));

  a_illegal_not_run_f :
  assert property (@(posedge i_clk) !rst_n || !exec || !illegal);

  a_error_ends_issue_f :
  assert property (@(posedge i_clk)
    !rst_n || !error_drain_r || error_issue_r || (slot.kind == OP_IDLE));

  a_error_kept_f :
  assert property (@(posedge i_clk) !rst_n || !error_drain_r || !busy
    || (!take && (aborted || (err_code == error_code_r))));

  a_error_reported_f :
  assert property (@(posedge i_clk) !rst_n || !done_pulse || !error_drain_r
    || (err_code == error_code_r));

  a_drain_bound_f :
  assert property (@(posedge i_clk) !rst_n || !error_drain_r || (32'(drain_count_r) <= DRAIN + 1));

  a_fetch_gap_f :
  assert property (@(posedge i_clk) !rst_n || (32'(wait_count_r) <= FETCH_GAP));

  a_no_instance_f :
  assert property (@(posedge i_clk) !rst_n || !done_pulse
    || ((err_code == ERR_NO_INSTANCE) == empty_run_r) && (!empty_run_r || !aborted));

  a_steps_saturates_f :
  assert property (@(posedge i_clk) !rst_n || !steps_full_r || (steps == '1));

  a_entry_state_f :
  assert property (@(posedge i_clk) !rst_n || !entry_due_r || entry_ok);

  a_pass_switch_f :
  assert property (@(posedge i_clk) !rst_n || (predict_end == u_seq.pass_switch));

  a_predict_reads_only_f :
  assert property (@(posedge i_clk)
    !rst_n || !predict_slot_r || (slot.kind == OP_READ) || (slot.kind == OP_IDLE));

  a_test_element_whole_f :
  assert property (@(posedge i_clk) !rst_n || !test_element_r || u_seq.elem_active);

  a_close_at_rest_f :
  assert property (@(posedge i_clk) !rst_n || (slot.tmode != TM_CLOSE)
    || (abort_in_test_r && !mem_state_r && !u_seq.elem_active));

  a_no_check_after_abort_f :
  assert property (@(posedge i_clk) !rst_n || (slot.tmode != TM_CHECK) || !abort_in_test_r);

  a_held_abort_reported_f :
  assert property (@(posedge i_clk) !rst_n || !done_pulse || !abort_in_test_r || aborted);

  a_held_waits_for_state_f :
  assert property (@(posedge i_clk) !rst_n || !held || !exec || mem_state_r);

  a_held_at_rest_ends_f :
  assert property (@(posedge i_clk) !rst_n || !held_at_rest_r || aborted);

  a_held_cuts_pause_f :
  assert property (@(posedge i_clk) !rst_n || !abort_in_test_r || !u_seq.pause_active_r);

  a_abort_stops_issue_f :
  assert property (@(posedge i_clk) !rst_n || !abort_stop_r || (slot.kind == OP_IDLE));

  a_end_slot_ends_pass_f :
  assert property (@(posedge i_clk) !rst_n || !(done_pulse || u_seq.o_grp_end) || !test_issued_r);

  a_nothing_after_end_slot_f :
  assert property (@(posedge i_clk) !rst_n || !pass_ended_r || (slot.kind == OP_IDLE));

  // Invariants of the induction
  a_budget_state_f :
  assert property (@(posedge i_clk) !rst_n || (state == STATE_IDLE) || budget_ok);

  a_flags_state_f :
  assert property (@(posedge i_clk) !rst_n || flags_ok);

  a_run_state_f :
  assert property (@(posedge i_clk) !rst_n || run_ok);

  a_decode_state_f :
  assert property (@(posedge i_clk) !rst_n || decode_ok);

  a_engine_state_f :
  assert property (@(posedge i_clk) !rst_n || engine_ok);

  a_predict_state_f :
  assert property (@(posedge i_clk) !rst_n || predict_ok);

  a_fetch_state_f :
  assert property (@(posedge i_clk) !rst_n || fetch_ok);

  a_pass_state_f :
  assert property (@(posedge i_clk) !rst_n || pass_ok);

  a_end_slot_state_f :
  assert property (@(posedge i_clk) !rst_n || end_slot_ok);

  a_issued_state_f :
  assert property (@(posedge i_clk) !rst_n || issued_ok);

  a_abort_state_f :
  assert property (@(posedge i_clk) !rst_n || abort_ok);

  a_empty_state_f :
  assert property (@(posedge i_clk) !rst_n || empty_ok);

  a_error_state_f :
  assert property (@(posedge i_clk) !rst_n || error_ok);

  // The test pass replays the prediction pass only if the store keeps its
  // words during a run. The proof of the any-word store assumes it, and the
  // replay proof checks it.
`ifdef FORMAL
  m_test_pass_clean_f :
  assume property (@(posedge i_clk) !rst_n || !take || !test_running_r || test_clean);
`else
  a_test_pass_clean_f :
  assert property (@(posedge i_clk) !rst_n || !take || !test_running_r || test_clean);
`endif
`endif

`ifdef FORMAL
  // Reset in the first step, as the bench does
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!rst_n);
  end
`else
  // PROPERTIES, SIMULATION FORM
  a_within_budget :
  assert property (@(posedge i_clk) disable iff (!rst_n) busy |-> STEP_W'(group_exec_r) <= step_budget);

  a_budget_error :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    take && !abort && at_budget |-> take_err == ERR_STEP_BUDGET);

  a_illegal_error :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    take && !abort && !at_budget && !pc_err && illegal |-> take_err == ERR_ILLEGAL_OPCODE);

  a_illegal_not_run :
  assert property (@(posedge i_clk) disable iff (!rst_n) exec |-> !illegal);

  a_error_ends_issue :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    error_drain_r && !error_issue_r |-> slot.kind == OP_IDLE);

  a_error_kept :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    error_drain_r && busy |-> !take && (aborted || err_code == error_code_r));

  a_error_reported :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    done_pulse && error_drain_r |-> err_code == error_code_r);

  a_drain_bound :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    error_drain_r |-> 32'(drain_count_r) <= DRAIN + 1);

  a_fetch_gap :
  assert property (@(posedge i_clk) disable iff (!rst_n) 32'(wait_count_r) <= FETCH_GAP);

  a_no_instance :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    done_pulse |-> (err_code == ERR_NO_INSTANCE) == empty_run_r && !(empty_run_r && aborted));

  a_steps_saturates :
  assert property (@(posedge i_clk) disable iff (!rst_n) steps == '1 && !start |=> steps == '1);

  a_entry_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) group_start || predict_end |=> entry_ok);

  a_pass_switch :
  assert property (@(posedge i_clk) disable iff (!rst_n) predict_end == u_seq.pass_switch);

  a_predict_reads_only :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    predict_slot_r |-> slot.kind inside {OP_READ, OP_IDLE});

  a_test_element_whole :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    u_seq.elem_active && test_running_r && !(u_seq.elem_last && !hold) |=> u_seq.elem_active);

  a_close_at_rest :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    slot.tmode == TM_CLOSE |-> abort_in_test_r && !mem_state_r && !u_seq.elem_active);

  a_no_check_after_abort :
  assert property (@(posedge i_clk) disable iff (!rst_n) abort_in_test_r |-> slot.tmode != TM_CHECK);

  a_held_abort_reported :
  assert property (@(posedge i_clk) disable iff (!rst_n) done_pulse && abort_in_test_r |-> aborted);

  a_held_waits_for_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) held && exec |-> mem_state_r);

  a_held_at_rest_ends :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    held && test_running_r && !mem_state_r && !u_seq.elem_active && !aborted |=> aborted);

  a_held_cuts_pause :
  assert property (@(posedge i_clk) disable iff (!rst_n) abort_in_test_r |-> !u_seq.pause_active_r);

  a_abort_stops_issue :
  assert property (@(posedge i_clk) disable iff (!rst_n) abort_stop_r |-> slot.kind == OP_IDLE);

  a_end_slot_ends_pass :
  assert property (@(posedge i_clk) disable iff (!rst_n) done_pulse || u_seq.o_grp_end |-> !test_issued_r);

  a_nothing_after_end_slot :
  assert property (@(posedge i_clk) disable iff (!rst_n) pass_ended_r |-> slot.kind == OP_IDLE);

  a_test_pass_clean :
  assert property (@(posedge i_clk) disable iff (!rst_n) take && test_running_r |-> test_clean);

  // Invariants of the induction
  a_budget_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) (state != STATE_IDLE) |-> budget_ok);

  a_flags_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) flags_ok);

  a_run_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) run_ok);

  a_decode_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) decode_ok);

  a_engine_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) engine_ok);

  a_predict_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) predict_ok);

  a_fetch_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) fetch_ok);

  a_pass_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) pass_ok);

  a_end_slot_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) end_slot_ok);

  a_issued_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) issued_ok);

  a_abort_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) abort_ok);

  a_empty_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) empty_ok);

  a_error_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) error_ok);
`endif

endmodule
