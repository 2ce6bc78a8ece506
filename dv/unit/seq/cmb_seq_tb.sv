// Unit testbench of the sequencer against an expected-slot generator written from the specification.
module cmb_seq_tb;

  import cmb_pkg::*;

  localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST;
  localparam int unsigned ROM_LAST = 54;
  localparam int unsigned TIMEOUT = 400000;

  // Turnaround of a test pass: the build's largest read latency plus one
  function automatic int unsigned spec_gap();
    int unsigned lat;
    lat = 0;
    foreach (cmb_cfg_pkg::INST[i]) begin
      if (32'(cmb_cfg_pkg::INST[i].read_lat) > lat) lat = 32'(cmb_cfg_pkg::INST[i].read_lat);
    end
    return lat + 1;
  endfunction

  localparam int unsigned GAP_TB = spec_gap();

  bit trans_run = 1'b0;  // runs and the model are transparent

  // CLOCK AND DUT
  logic        clk;
  int unsigned cyc;

  initial begin
    clk = 1'b0;
    cyc = 0;
    forever begin
      #5 clk = 1'b1;
      cyc++;
      #5 clk = 1'b0;
    end
  end

  logic                     rst_n;
  logic                     start;
  logic                     abort;
  mode_reg_t                mode;
  logic      [  STEP_W-1:0] step_budget;
  logic                     ucode_we;
  logic      [    PC_W-1:0] ucode_addr;
  logic      [ INSTR_W-1:0] ucode_wdata;
  logic                     grp_valid;
  logic      [NUM_INST-1:0] grp_mask;
  logic      [ DEPTH_W-1:0] grp_depth_max;
  logic      [    AW_W-1:0] grp_aw_max;
  logic                     grp_last;
  logic                     grp_empty;
  logic                     grp_next;
  logic                     run_active;
  logic                     run_start;
  slot_t                    slot;
  logic                     hold;
  logic                     busy;
  logic                     done_pulse;
  err_code_e                err_code;
  logic                     aborted;
  logic                     stopped = 1'b0;  // fail capture is not part of this bench
  logic      [    PC_W-1:0] pc;
  logic      [         2:0] stack_depth;
  logic      [  STEP_W-1:0] steps;

  /* verilator lint_off PINCONNECTEMPTY */
  cmb_sequencer dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_abort        (abort),
      .i_mode         (mode),
      .i_retest_en    (1'b0),
      .i_step_budget  (step_budget),
      .i_ucode_we     (ucode_we),
      .i_ucode_addr   (ucode_addr),
      .i_ucode_wdata  (ucode_wdata),
      .i_grp_valid    (grp_valid),
      .i_grp_mask     (grp_mask),
      .i_grp_depth_max(grp_depth_max),
      .i_grp_aw_max   (grp_aw_max),
      .i_grp_last     (grp_last),
      .i_grp_empty    (grp_empty),
      .o_grp_next     (grp_next),
      .o_run_active   (run_active),
      .o_run_start    (run_start),
      .o_rewind       (),
      .i_capture_idle (1'b1),
      .o_pass_start   (),
      .o_pass_end     (),
      .i_retest_go    (1'b0),
      .o_retest_pass  (),
      .o_grp_end      (),
      .i_rom_sel_empty(1'b1),
      .i_rom_len      ('0),
      .o_rom_run      (),
      .o_slot         (slot),
      .i_hold         (hold),
      .o_busy         (busy),
      .o_done_pulse   (done_pulse),
      .o_err_code     (err_code),
      .o_aborted      (aborted),
      .o_pc           (pc),
      .o_stack_depth  (stack_depth),
      .o_steps        (steps)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ROM UNDER DIRECT READ
  logic         [   PC_W-1:0] rom_addr;
  builtin_alg_e               rom_alg;
  logic         [INSTR_W-1:0] rom_word;
  logic         [   PC_W-1:0] rom_alg_start;
  logic         [   PC_W-1:0] rom_last_pc;

  cmb_alg_rom u_rom_check (
      .i_clk      (clk),
      .i_ce       (1'b1),
      .i_addr     (rom_addr),
      .i_alg      (rom_alg),
      .o_rdata    (rom_word),
      .o_alg_start(rom_alg_start),
      .o_last_pc  (rom_last_pc)
  );

  // SCHEDULER STUB
  int unsigned num_groups;
  int unsigned grp_depth[4];
  int unsigned grp_aw[4];
  int unsigned grp_delay;  // cycles without a valid group after each next
  int unsigned grp_idx;
  int unsigned grp_wait;
  int unsigned grp_next_count;

  always @(posedge clk) begin
    if (run_start) begin
      grp_idx  <= 0;
      grp_wait <= 0;
    end else if (grp_next) begin
      grp_idx        <= grp_idx + 1;
      grp_wait       <= grp_delay;
      grp_next_count <= grp_next_count + 1;
    end else if (grp_wait != 0) begin
      grp_wait <= grp_wait - 1;
    end
  end

  always_comb begin
    grp_valid     = (grp_wait == 0) && (grp_idx < num_groups);
    grp_mask      = NUM_INST'(1);
    grp_depth_max = DEPTH_W'(grp_depth[grp_idx%4]);
    grp_aw_max    = AW_W'(grp_aw[grp_idx%4]);
    grp_last      = (grp_idx + 1 >= num_groups);
  end

  // RUN START MONITOR
  // o_run_start may only follow a START by one cycle, also in the first cycle after a reset
  bit          start_q;
  int unsigned stray_run_starts;

  always @(posedge clk) begin
    if (rst_n && run_start && !start_q) stray_run_starts <= stray_run_starts + 1;
    start_q <= rst_n && start;
  end

  // RANDOM SOURCE
  int unsigned rng_state;

  function automatic int unsigned rng();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  // INSTRUCTION ENCODERS
  // Encoder arguments are plain integers and only their field width is used.
  /* verilator lint_off UNUSEDSIGNAL */
  // Operation string: w/r/n/i for write, read, read without compare, idle, each followed by 0 or 1.
  function automatic logic [INSTR_W-1:0] el(input bit dir, input bit order, input int amode,
                                            input int pow_bit, input string ops,
                                            input int hammer = 0);
    logic [INSTR_W-1:0] w;
    int n;
    w = '0;
    w[47:44] = 4'h1;
    w[43] = dir;
    w[42] = order;
    w[41:40] = 2'(amode);
    w[39:36] = 4'(pow_bit);
    w[32:25] = 8'(hammer);
    n = 0;
    for (int c = 0; c < ops.len(); c += 3) begin
      logic [1:0] kind;
      case (ops[c])
        "w": kind = 2'd0;
        "r": kind = 2'd1;
        "n": kind = 2'd2;
        default: kind = 2'd3;
      endcase
      w[3*n+:3] = {kind, (ops[c+1] == "1")};
      n++;
    end
    w[35:33] = 3'(n - 1);
    return w;
  endfunction

  function automatic logic [INSTR_W-1:0] bgb(input int mask, input int walk_last = 0);
    return {4'h2, 8'(mask), 8'(walk_last), 28'd0};
  endfunction

  function automatic logic [INSTR_W-1:0] bge();
    return {4'h3, 44'd0};
  endfunction

  function automatic logic [INSTR_W-1:0] repb(input int count);
    return {4'h4, 16'(count), 28'd0};
  endfunction

  function automatic logic [INSTR_W-1:0] repe();
    return {4'h5, 44'd0};
  endfunction

  function automatic logic [INSTR_W-1:0] pause(input logic [31:0] cycles);
    return {4'h6, 12'd0, cycles};
  endfunction

  function automatic logic [INSTR_W-1:0] fin();
    return {4'h0, 44'd0};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // PROGRAMS
  logic [INSTR_W-1:0] prog[UCODE_DEPTH];
  logic [INSTR_W-1:0] rom_model[$];
  // Entry points as specified, reserved algorithms past the last entry
  int unsigned alg_base[8] = '{0, 7, 14, 21, 1, ROM_LAST + 1, ROM_LAST + 1, ROM_LAST + 1};

  task automatic clear_prog();
    for (int i = 0; i < UCODE_DEPTH; i++) prog[i] = fin();
  endtask

  // Built-in algorithms as listed in the specification, packed in order with an END after each.
  task automatic build_rom_model();
    rom_model.delete();
    rom_model.push_back(el(0, 0, 0, 0, "w0"));
    rom_model.push_back(el(0, 0, 0, 0, "r0,w1"));
    rom_model.push_back(el(0, 0, 0, 0, "r1,w0"));
    rom_model.push_back(el(1, 0, 0, 0, "r0,w1"));
    rom_model.push_back(el(1, 0, 0, 0, "r1,w0"));
    rom_model.push_back(el(0, 0, 0, 0, "r0"));
    rom_model.push_back(fin());
    rom_model.push_back(el(0, 0, 0, 0, "w0"));
    rom_model.push_back(el(0, 0, 0, 0, "r0,w0,r0,r0,w1,r1"));
    rom_model.push_back(el(0, 0, 0, 0, "r1,w1,r1,r1,w0,r0"));
    rom_model.push_back(el(1, 0, 0, 0, "r0,w0,r0,r0,w1,r1"));
    rom_model.push_back(el(1, 0, 0, 0, "r1,w1,r1,r1,w0,r0"));
    rom_model.push_back(el(0, 0, 0, 0, "r0"));
    rom_model.push_back(fin());
    rom_model.push_back(bgb(1 << PAT_CHECKER));
    rom_model.push_back(el(0, 0, 0, 0, "w0"));
    rom_model.push_back(el(0, 0, 0, 0, "r0"));
    rom_model.push_back(el(0, 0, 0, 0, "w1"));
    rom_model.push_back(el(0, 0, 0, 0, "r1"));
    rom_model.push_back(bge());
    rom_model.push_back(fin());
    rom_model.push_back(el(0, 0, 0, 0, "w0"));
    for (int i = 0; i < 16; i++) begin
      rom_model.push_back(el(0, 0, 2, i, "r0,w1"));
      rom_model.push_back(el(1, 0, 2, i, "r1,w0"));
    end
    rom_model.push_back(fin());
  endtask

  // Entries as listed in hex in the specification
  function automatic logic [INSTR_W-1:0] spec_rom_word(input int unsigned entry);
    logic [INSTR_W-1:0] table_words[21];
    logic [INSTR_W-1:0] word;
    table_words = '{
        48'h1000_0000_0000,
        48'h1002_0000_000A,
        48'h1002_0000_0003,
        48'h1802_0000_000A,
        48'h1802_0000_0003,
        48'h1000_0000_0002,
        48'h0000_0000_0000,
        48'h1000_0000_0000,
        48'h100A_0001_9482,
        48'h100A_0001_06CB,
        48'h180A_0001_9482,
        48'h180A_0001_06CB,
        48'h1000_0000_0002,
        48'h0000_0000_0000,
        48'h2020_0000_0000,
        48'h1000_0000_0000,
        48'h1000_0000_0002,
        48'h1000_0000_0001,
        48'h1000_0000_0003,
        48'h3000_0000_0000,
        48'h0000_0000_0000
    };
    if (entry <= 20) return table_words[entry];
    if (entry == 21) return 48'h1000_0000_0000;
    if (entry == ROM_LAST) return 48'h0000_0000_0000;
    word = (entry % 2 == 0) ? 48'h1202_0000_000A : 48'h1A02_0000_0003;
    word[39:36] = 4'((entry - 22) / 2);
    return word;
  endfunction

  task automatic load_prog();
    for (int i = 0; i < UCODE_DEPTH; i++) begin
      @(negedge clk);
      ucode_we    = 1'b1;
      ucode_addr  = PC_W'(i);
      ucode_wdata = prog[i];
    end
    @(negedge clk);
    ucode_we = 1'b0;
  endtask

  // EXPECTED STREAM GENERATOR
  slot_t exp_slots[$];
  int exp_gap_min[$];
  int exp_gap_max[$];  // -1: no bound (first slot of a group)
  bit exp_turn[$];  // turnaround slot of a test pass, idle in any form
  err_code_e exp_err;
  int unsigned exp_steps;
  int unsigned exp_pc;  // last instruction taken, erroring or not, 0 after a range error
  int unsigned exp_max_depth;

  typedef struct {
    bit          is_bg;
    int unsigned body;
    int unsigned count;
    int unsigned mask;
    int unsigned walk_last;
    int unsigned saved_pat;
    int unsigned saved_walk;
    int unsigned saved_iter;
  } frame_s;

  function automatic logic [31:0] lfsr_step(input logic [31:0] v);
    return {v[30:0], 1'b0} ^ (v[31] ? LFSR_TAPS : 32'd0);
  endfunction

  // Transparent runs: each group runs a prediction pass (pass 0) and a test pass (pass 1).
  function automatic void generate_expected(input prog_src_e src, input builtin_alg_e alg,
                                            input logic [31:0] budget, input bit sel_empty);
    frame_s stack[$];
    logic [31:0] lfsr;
    int unsigned pat, walk, iter, model_pc, last_pc;
    int gap_min, gap_max;
    bit had_elem;
    logic [INSTR_W-1:0] w;

    exp_slots.delete();
    exp_gap_min.delete();
    exp_gap_max.delete();
    exp_turn.delete();
    exp_err       = ERR_NONE;
    exp_steps     = 0;
    exp_pc        = 0;
    exp_max_depth = 0;
    if (sel_empty) begin
      exp_err = ERR_NO_INSTANCE;
      return;
    end
    if (src == SRC_ROM_TEST) return;

    for (int g = 0; g < int'(num_groups); g++) begin
      int unsigned len_lin, len_pow;
      len_lin  = grp_depth[g];
      len_pow  = 1 << grp_aw[g];
      had_elem = 0;
      gap_min  = 0;
      gap_max  = 2;

      for (int pass = 0; pass < (trans_run ? 2 : 1); pass++) begin
        int unsigned group_steps;
        bit group_done, predict, mem_state;
        tmode_e tmode;
        predict = trans_run && (pass == 0);
        tmode   = !trans_run ? TM_OFF : (predict ? TM_PREDICT : TM_TEST);

        // every group and every pass starts like a run
        stack.delete();
        lfsr        = LFSR_SEED;
        group_steps = 0;
        pat         = 0;
        walk        = 0;
        iter        = 0;
        mem_state   = 0;
        model_pc    = (src == SRC_BUILTIN_ONE) ? alg_base[alg] : 0;
        last_pc     = (src == SRC_UCODE) ? UCODE_DEPTH - 1 : ROM_LAST;
        group_done  = 0;

        while (!group_done) begin
          logic [3:0] opc;
          exp_pc = model_pc % UCODE_DEPTH;
          if (group_steps == budget) begin
            exp_err = ERR_STEP_BUDGET;
            return;
          end
          // pc reads 0 after a fetch past the program of any source
          if (model_pc > last_pc) begin
            exp_pc  = 0;
            exp_err = ERR_PC_RANGE;
            return;
          end
          w   = (src == SRC_UCODE) ? prog[model_pc] : rom_model[model_pc];
          opc = w[47:44];
          if (opc > 4'h6 || (opc == 4'h1 && w[41:40] == 2'd3) || (opc == 4'h2 && w[43:36] == 0)) begin
            exp_err = ERR_ILLEGAL_OPCODE;
            return;
          end
          if ((opc == 4'h2 || opc == 4'h4) && stack.size() == LOOP_DEPTH) begin
            exp_err = ERR_STACK_OVERFLOW;
            return;
          end
          if ((opc == 4'h3 && (stack.size() == 0 || !stack[$].is_bg))
              || (opc == 4'h5 && (stack.size() == 0 || stack[$].is_bg))) begin
            exp_err = ERR_STACK_UNDERFLOW;
            return;
          end

          // program rules of the prediction pass
          if (predict && opc == 4'h1) begin
            bit seen, state;
            seen  = 0;
            state = mem_state;
            for (int unsigned j = 0; j <= 32'(w[35:33]); j++) begin
              logic [1:0] kind;
              kind = w[3*j+1+:2];
              if (kind == 2'd3) continue;
              if (!seen && kind == 2'd0) begin
                exp_err = ERR_T_FIRST_OP;
                return;
              end
              seen = 1;
            end
            for (int unsigned j = 0; j <= 32'(w[35:33]); j++) begin
              logic [2:0] op;
              op = w[3*j+:3];
              if (op[2:1] == 2'd0) state = op[0];
              else if (op[2:1] != 2'd3 && op[0] != state) begin
                exp_err = ERR_T_READ_POL;
                return;
              end
            end
          end
          if (predict && mem_state && (opc == 4'h0 || (opc >= 4'h2 && opc <= 4'h5))) begin
            exp_err = ERR_T_STATE;
            return;
          end

          exp_steps++;
          group_steps++;
          if ((opc == 4'h2 || opc == 4'h4) && stack.size() + 1 > exp_max_depth) begin
            exp_max_depth = stack.size() + 1;
          end

          case (opc)
            4'h1: begin
              int unsigned len, last_op, hammer, issued;
              len     = (w[41:40] == 2'd0) ? len_lin : len_pow;
              last_op = 32'(w[35:33]);
              hammer  = 32'(w[32:25]);
              issued  = 0;
              for (int unsigned k = 0; k < len; k++) begin
                int last_issued;
                bit after_read;
                // last operation issued at this address
                last_issued = -1;
                for (int unsigned j = 0; j <= last_op; j++) begin
                  if (!predict || w[3*j+1+:2] == 2'd1) last_issued = int'(j);
                end
                after_read = 0;
                for (int unsigned j = 0; j <= last_op; j++) begin
                  logic [2:0] op;
                  int unsigned reps;
                  op   = w[3*j+:3];
                  reps = (op[2:1] == 2'd0) ? hammer + 1 : 1;
                  if (predict && op[2:1] != 2'd1) continue;
                  // turnaround before a write that follows a read
                  if (trans_run && !predict && op[2:1] == 2'd0 && after_read) begin
                    for (int t = 0; t < int'(GAP_TB); t++) begin
                      slot_t s;
                      s = SLOT_IDLE;
                      exp_slots.push_back(s);
                      exp_turn.push_back(1);
                      exp_gap_min.push_back(0);
                      exp_gap_max.push_back(0);
                    end
                  end
                  if (op[2:1] != 2'd3) after_read = (op[2:1] != 2'd0);
                  for (int unsigned h = 0; h < reps; h++) begin
                    slot_t s;
                    s         = SLOT_IDLE;
                    s.tmode   = tmode;
                    s.kind    = op_kind_e'(op[2:1]);
                    s.pol     = op[0];
                    s.first   = (issued == 0);
                    s.advance = (int'(j) == last_issued && h == reps - 1);
                    s.clear   = 1'b0;
                    s.dir     = w[43];
                    s.order   = w[42];
                    s.mode    = addr_mode_e'(w[41:40]);
                    s.pow_bit = w[39:36];
                    s.bg      = '{pattern: pattern_e'(pat), walk: WALK_W'(walk), lfsr: lfsr};
                    s.tag     = '{pc: PC_W'(model_pc), op: OP_IDX_W'(j), iter: ITER_W'(iter)};
                    exp_slots.push_back(s);
                    exp_turn.push_back(0);
                    if (s.first) begin
                      exp_gap_min.push_back(had_elem ? gap_min : 0);
                      exp_gap_max.push_back(had_elem ? gap_max : -1);
                    end else begin
                      exp_gap_min.push_back(0);
                      exp_gap_max.push_back(0);
                    end
                    issued++;
                  end
                end
              end
              for (int unsigned j = 0; j <= last_op; j++) begin
                if (w[3*j+1+:2] == 2'd0) mem_state = w[3*j];
              end
              if (issued > 0) begin
                had_elem = 1;
                gap_min  = 0;
                gap_max  = 2;
              end else begin
                gap_max++;
              end
              model_pc++;
            end
            4'h2: begin
              frame_s f;
              f.is_bg      = 1;
              f.body       = model_pc + 1;
              f.count      = 0;
              f.mask       = 32'(w[43:36]);
              f.walk_last  = 32'(w[35:28]);
              f.saved_pat  = pat;
              f.saved_walk = walk;
              f.saved_iter = iter;
              stack.push_back(f);
              for (int p = 7; p >= 0; p--) if (f.mask[p]) pat = p;
              walk = 0;
              iter = 0;
              gap_max++;
              model_pc++;
            end
            4'h3: begin
              int unsigned next_pat;
              bit walking;
              lfsr    = lfsr_step(lfsr);
              walking = (pat == 32'(PAT_WALK_ONES) || pat == 32'(PAT_WALK_ZEROS));
              next_pat = 8;
              for (int p = 7; p > int'(pat); p--) if (stack[$].mask[p]) next_pat = p;
              gap_max++;
              if (walking && walk < stack[$].walk_last) begin
                walk++;
                iter++;
                model_pc = stack[$].body;
              end else if (next_pat < 8) begin
                pat  = next_pat;
                walk = 0;
                iter++;
                model_pc = stack[$].body;
              end else begin
                pat  = stack[$].saved_pat;
                walk = stack[$].saved_walk;
                iter = stack[$].saved_iter;
                void'(stack.pop_back());
                model_pc++;
              end
            end
            4'h4: begin
              frame_s f;
              f = '{is_bg: 0, body: model_pc + 1, count: 32'(w[43:28]), default: 0};
              stack.push_back(f);
              gap_max++;
              model_pc++;
            end
            4'h5: begin
              gap_max++;
              if (stack[$].count != 0) begin
                frame_s top;
                top = stack[$];
                top.count--;
                stack[stack.size()-1] = top;
                model_pc = top.body;
              end else begin
                void'(stack.pop_back());
                model_pc++;
              end
            end
            4'h6: begin
              // a prediction pass issues no pause slot
              if (!predict) gap_min += int'(w[31:0]) + 1;
              gap_max += predict ? 1 : int'(w[31:0]) + 1;
              model_pc++;
            end
            default: begin
              if (src == SRC_BUILTIN_SET && model_pc != ROM_LAST) begin
                gap_max++;
                model_pc++;
              end else begin
                group_done = 1;
                gap_max++;
              end
            end
          endcase
        end

        // the test pass ends with the check slot
        if (trans_run && !predict) begin
          slot_t s;
          s       = SLOT_IDLE;
          s.tmode = TM_CHECK;
          exp_slots.push_back(s);
          exp_turn.push_back(0);
          exp_gap_min.push_back(gap_min);
          exp_gap_max.push_back(gap_max);
        end
      end
    end
  endfunction

  // RUN DRIVER
  slot_t run_slots[$];  // slot built in each cycle after the start cycle
  bit run_holds[$];  // hold in the cycle that built it
  int unsigned run_cycles;  // start cycle to done cycle
  err_code_e run_err;
  bit run_aborted;
  int unsigned run_steps;
  int unsigned run_grp_next;
  int unsigned run_max_depth;
  int unsigned run_pc;
  bit run_flags_ok;  // run_active follows busy, stopped stays low
  int unsigned hold_pct;
  int unsigned abort_at;  // cycles after start, 0 for none
  int unsigned abort_at2 = 0;  // a second ABORT
  bit sel_empty;

  task automatic do_run();
    int unsigned start_cyc;
    int unsigned k;
    bit prev_hold;
    run_slots.delete();
    run_holds.delete();
    grp_next_count = 0;
    run_max_depth  = 0;
    run_flags_ok   = 1;
    @(negedge clk);
    start     = 1'b1;
    grp_empty = sel_empty;
    start_cyc = cyc;
    @(negedge clk);
    start     = 1'b0;
    prev_hold = 1'b0;
    k         = 1;
    forever begin
      if (k >= 2) begin
        run_slots.push_back(slot);
        run_holds.push_back(prev_hold);
      end
      hold  = (hold_pct != 0) && ((rng() % 100) < hold_pct);
      abort = ((abort_at != 0) && (k == abort_at)) || ((abort_at2 != 0) && (k == abort_at2));
      #1;
      prev_hold = hold;
      if (32'(stack_depth) > run_max_depth) run_max_depth = 32'(stack_depth);
      if (run_active != busy || stopped) run_flags_ok = 0;
      if (done_pulse) break;
      if (k > TIMEOUT) begin
        $display("timeout");
        break;
      end
      @(negedge clk);
      k++;
    end
    run_cycles = cyc - start_cyc;
    @(negedge clk);
    hold         = 1'b0;
    abort        = 1'b0;
    run_err      = err_code;
    run_aborted  = aborted;
    run_steps    = steps;
    run_pc       = 32'(pc);
    run_grp_next = grp_next_count;
  endtask

  // CHECKS
  int unsigned passed = 0;
  int unsigned failed = 0;
  bit          case_ok;
  string       case_name;
  int          max_plain_gap;

  task automatic begin_case(input string name);
    case_name = name;
    case_ok   = 1;
  endtask

  task automatic check(input bit cond, input string what);
    if (!cond) begin
      $display("  FAIL %s: %s", case_name, what);
      case_ok = 0;
    end
  endtask

  task automatic end_case();
    if (case_ok) passed++;
    else failed++;
    $display("%s %s", case_ok ? "PASS" : "FAIL", case_name);
  endtask

  task automatic start_pulse();
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  // ABORT in every cycle from first to the end of a clean run of clean_cycles. The
  // error code and the run length must not change. The aborted flag is expected before
  // the last cycle only where sets_aborted is given.
  task automatic abort_sweep(input int unsigned first, input int unsigned clean_cycles,
                             input err_code_e err, input bit sets_aborted);
    for (int unsigned at = first; at <= clean_cycles; at++) begin
      abort_at = at;
      do_run();
      check(run_err == err && run_aborted == (sets_aborted && at != clean_cycles), $sformatf(
            "abort at %0d: error %0d, aborted %0d", at, run_err, run_aborted));
      check(run_cycles == clean_cycles, $sformatf(
            "abort at %0d: %0d cycles, %0d without", at, run_cycles, clean_cycles));
    end
    abort_at = 0;
  endtask

  // Removes the held cycles, checks the clear slot and compares element slots and gaps.
  task automatic check_stream(input bit full_run);
    slot_t s;
    int e, gap, clears;
    bit first_seen;
    e          = 0;
    gap        = 0;
    clears     = 0;
    first_seen = 0;
    for (int i = 0; i < run_slots.size(); i++) begin
      s = run_slots[i];
      if (run_holds[i]) begin
        check(s == SLOT_IDLE, $sformatf("slot issued while held at %0d", i));
        continue;
      end
      if (!first_seen) begin
        first_seen = 1;
        if (abort_at == 0 || abort_at > 2)
          check(s.clear && s.kind == OP_IDLE, "first slot is not the clear slot");
      end
      if (s.clear) begin
        clears++;
        check(s.kind == OP_IDLE, "clear slot carries an operation");
        continue;
      end
      if (e < exp_slots.size() && exp_turn[e]) begin
        if (s.kind != OP_IDLE || s.first || s.advance || !(s.tmode inside {TM_OFF, TM_TEST})) begin
          check(0, $sformatf("turnaround slot %0d: got %h", e, s));
          return;
        end
        if (gap != 0) begin
          check(0, $sformatf("%0d idle slots inside the turnaround at slot %0d", gap, e));
          return;
        end
        e++;
        continue;
      end
      if (s == SLOT_IDLE) begin
        gap++;
        continue;
      end
      if (e >= exp_slots.size()) begin
        check(0, $sformatf("extra slot %0d", e));
        return;
      end
      if (s != exp_slots[e]) begin
        check(0, $sformatf("slot %0d: got %h expected %h", e, s, exp_slots[e]));
        return;
      end
      if (e > 0 && exp_gap_max[e] >= 0) begin
        if (gap < exp_gap_min[e] || gap > exp_gap_max[e]) begin
          check(0, $sformatf(
                "gap %0d before slot %0d outside %0d..%0d", gap, e, exp_gap_min[e], exp_gap_max[e]
                ));
          return;
        end
        if (s.first && exp_gap_max[e] == 2 && gap > max_plain_gap) max_plain_gap = gap;
      end
      gap = 0;
      e++;
    end
    if (full_run)
      check(e == exp_slots.size(), $sformatf("%0d of %0d slots issued", e, exp_slots.size()));
    check(clears <= 1, "more than one clear slot");
  endtask

  // Done must come at least the drain time after the last slot leaves the root register.
  localparam int unsigned DRAIN = fabric_levels(NUM_INST) + WRAP_FLAG_LAT + RETURN_LAT + 1;
  int unsigned min_drain = '1;

  task automatic check_drain();
    int last;
    last = -1;
    foreach (run_slots[i]) if (run_slots[i] != SLOT_IDLE) last = i;
    if (last >= 0) begin
      int unsigned wait_cycles;
      wait_cycles = run_cycles - (2 + last);
      check(wait_cycles >= DRAIN, $sformatf("done %0d cycles after the last slot", wait_cycles));
      if (wait_cycles < min_drain) min_drain = wait_cycles;
    end
  endtask

  // Stream with held cycles removed, up to the last non-idle slot.
  function automatic void compact(output slot_t q[$]);
    int last;
    q.delete();
    foreach (run_slots[i]) if (!run_holds[i]) q.push_back(run_slots[i]);
    last = -1;
    foreach (q[i]) if (q[i] != SLOT_IDLE) last = i;
    while (q.size() > last + 1) void'(q.pop_back());
  endfunction

  task automatic run_against_model(input prog_src_e src, input builtin_alg_e alg,
                                   input logic [31:0] budget);
    mode             = '0;
    mode.src         = src;
    mode.alg         = alg;
    mode.transparent = trans_run;
    step_budget      = budget;
    generate_expected(src, alg, budget, sel_empty);
    do_run();
    check_stream(1);
    check_drain();
    check(run_err == exp_err, $sformatf("error code %0d, expected %0d", run_err, exp_err));
    check(run_steps == exp_steps, $sformatf("steps %0d, expected %0d", run_steps, exp_steps));
    check(!run_aborted, "aborted set");
    check(run_pc == exp_pc, $sformatf("pc %0d, expected %0d", run_pc, exp_pc));
    check(run_max_depth == exp_max_depth, $sformatf(
          "stack depth %0d, model %0d", run_max_depth, exp_max_depth));
    check(run_flags_ok, "run_active or stopped wrong");
    if (exp_err == ERR_NONE) check(run_grp_next == num_groups - 1, "group count");
  endtask

  task automatic run_and_check(input string name, input prog_src_e src,
                               input builtin_alg_e alg = ALG_MARCH_CM,
                               input logic [31:0] budget = STEP_BUDGET_RESET);
    begin_case(name);
    run_against_model(src, alg, budget);
    end_case();
  endtask

  task automatic set_groups(input int n, input int d0, input int a0, input int d1 = 1,
                            input int a1 = 0, input int d2 = 1, input int a2 = 0);
    num_groups   = n;
    grp_depth[0] = d0;
    grp_aw[0]    = a0;
    grp_depth[1] = d1;
    grp_aw[1]    = a1;
    grp_depth[2] = d2;
    grp_aw[2]    = a2;
  endtask

  // TESTS
  slot_t ref_stream[$];
  slot_t cmp_stream[$];
  int unsigned ref_cycles;

  // One element repeated 1001 times, 1 + 2 * 1001 + 1 steps per group
  task automatic load_repeat_program();
    clear_prog();
    prog[0] = repb(1000);
    prog[1] = el(0, 0, 0, 0, "w0");
    prog[2] = repe();
    prog[3] = fin();
    load_prog();
  endtask

  // A run that must repeat the reference stream slot for slot and take as many cycles
  task automatic rerun_against_reference(input string reference);
    do_run();
    compact(cmp_stream);
    check(cmp_stream == ref_stream, {"slot stream differs from ", reference});
    check(run_cycles == ref_cycles, $sformatf(
          "cycles %0d, %s %0d", run_cycles, reference, ref_cycles));
  endtask

  initial begin
    rst_n         = 1'b0;
    start         = 1'b0;
    abort         = 1'b0;
    hold          = 1'b0;
    mode          = '0;
    ucode_we      = 1'b0;
    ucode_addr    = '0;
    ucode_wdata   = '0;
    rom_addr      = '0;
    rom_alg       = ALG_MARCH_CM;
    step_budget   = STEP_BUDGET_RESET;
    grp_empty     = 1'b0;
    sel_empty     = 1'b0;
    grp_delay     = 0;
    hold_pct      = 0;
    abort_at      = 0;
    rng_state     = 32'h1234_5678;
    max_plain_gap = 0;
    set_groups(1, 16, 4);
    build_rom_model();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // every instruction class, two groups of different shapes
    clear_prog();
    prog[0]  = el(0, 0, 0, 0, "w0");
    prog[1]  = el(1, 1, 1, 0, "r0,n1,i0,w1");
    prog[2]  = el(0, 0, 2, 2, "r1,w0");
    prog[3]  = pause(0);
    prog[4]  = el(1, 0, 2, 5, "r0");
    prog[5]  = repb(1);
    prog[6]  = el(0, 1, 0, 0, "w1,r1");
    prog[7]  = repe();
    prog[8]  = bgb('b1100_0110, 1);
    prog[9]  = el(0, 0, 0, 0, "w0,r0");
    prog[10] = bge();
    prog[11] = pause(4);
    prog[12] = el(0, 0, 0, 0, "i1,i0");
    prog[13] = fin();
    load_prog();
    set_groups(2, 13, 4, 7, 3);
    run_and_check("all_classes_two_groups", SRC_UCODE);

    // group handoff with a slow scheduler
    grp_delay = 3;
    set_groups(3, 5, 3, 9, 4, 1, 0);
    run_and_check("three_groups_slow_scheduler", SRC_UCODE);
    grp_delay = 0;

    // nested loops to the full depth, walking patterns
    clear_prog();
    prog[0]  = bgb('b0011_0001, 2);
    prog[1]  = repb(2);
    prog[2]  = el(0, 0, 0, 0, "w0");
    prog[3]  = bgb('b1000_0010);
    prog[4]  = repb(1);
    prog[5]  = el(1, 0, 0, 0, "r1,w1");
    prog[6]  = repe();
    prog[7]  = bge();
    prog[8]  = el(0, 0, 0, 0, "r0");
    prog[9]  = repe();
    prog[10] = bge();
    prog[11] = el(0, 0, 0, 0, "r0");
    prog[12] = fin();
    load_prog();
    set_groups(1, 6, 3);
    run_and_check("nested_bg_rep_depth4", SRC_UCODE);

    // back-to-back loop ends and begins
    clear_prog();
    prog[0] = repb(2);
    prog[1] = bgb('b0000_0110);
    prog[2] = el(0, 0, 0, 0, "w1");
    prog[3] = bge();
    prog[4] = repe();
    prog[5] = repb(0);
    prog[6] = repe();
    prog[7] = el(0, 0, 0, 0, "r0");
    prog[8] = fin();
    load_prog();
    set_groups(1, 3, 2);
    run_and_check("adjacent_loop_instructions", SRC_UCODE);

    // hammer on writes only
    clear_prog();
    prog[0] = el(0, 0, 0, 0, "w0,r0,w1,r1", 3);
    prog[1] = el(1, 0, 0, 0, "w1", 255);
    prog[2] = fin();
    load_prog();
    set_groups(1, 5, 3);
    run_and_check("hammer", SRC_UCODE);

    // length one elements
    clear_prog();
    prog[0] = el(0, 0, 0, 0, "w0");
    prog[1] = el(0, 0, 1, 0, "r0");
    prog[2] = el(0, 0, 0, 0, "w1,r1");
    prog[3] = el(1, 0, 2, 3, "r1");
    prog[4] = fin();
    load_prog();
    set_groups(1, 1, 0);
    run_and_check("length_one", SRC_UCODE);

    // short pauses, exact idle count
    clear_prog();
    prog[0] = el(0, 0, 0, 0, "w0");
    prog[1] = pause(0);
    prog[2] = el(0, 0, 0, 0, "r0");
    prog[3] = pause(37);
    prog[4] = pause(2);
    prog[5] = el(0, 0, 0, 0, "r0");
    prog[6] = fin();
    load_prog();
    set_groups(1, 4, 2);
    run_and_check("pause_short", SRC_UCODE);

    // long pause: counter checked, then abort
    begin
      int unsigned seen;
      bit counted;
      begin_case("pause_long_counter_and_abort");
      clear_prog();
      prog[0] = el(0, 0, 0, 0, "w0");
      prog[1] = pause(32'hFFFF_FFFF);
      prog[2] = el(0, 0, 0, 0, "r0");
      prog[3] = fin();
      load_prog();
      set_groups(1, 4, 2);
      mode = '0;
      mode.src = SRC_UCODE;
      step_budget = STEP_BUDGET_RESET;
      start_pulse();
      seen = 0;
      counted = 1;
      for (int i = 0; i < 300; i++) begin
        @(negedge clk);
        if (dut.pause_active_r) begin
          if (seen > 0 && dut.pause_left_r != 32'hFFFF_FFFF - seen) counted = 0;
          seen++;
        end
      end
      check(seen > 250, "pause not entered");
      check(counted, "pause counter does not count down by one");
      check(dut.pause_left_r == 32'hFFFF_FFFF - (seen - 1), "pause counter value");
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      for (int i = 0; i < 40 && busy; i++) @(negedge clk);
      check(!busy && aborted && err_code == ERR_NONE, "abort in pause did not end the run");
      end_case();
    end

    // pause whose count crosses a 16-bit boundary
    clear_prog();
    prog[0] = el(0, 0, 0, 0, "w0");
    prog[1] = pause(32'h0001_0003);
    prog[2] = el(0, 0, 0, 0, "r0");
    prog[3] = fin();
    load_prog();
    set_groups(1, 2, 1);
    run_and_check("pause_65540", SRC_UCODE);

    // ERRORS
    set_groups(2, 4, 2, 3, 2);
    clear_prog();
    prog[0] = el(0, 0, 0, 0, "w0");
    prog[1] = {4'h9, 44'd0};
    load_prog();
    run_and_check("err_illegal_opcode", SRC_UCODE);

    clear_prog();
    prog[0] = el(0, 0, 0, 0, "w0");
    prog[1] = el(0, 0, 3, 0, "r0");
    load_prog();
    run_and_check("err_element_mode3", SRC_UCODE);

    clear_prog();
    prog[0] = bgb(0);
    load_prog();
    run_and_check("err_bg_empty_mask", SRC_UCODE);

    clear_prog();
    prog[0] = repb(1);
    prog[1] = bgb(1);
    prog[2] = repb(1);
    prog[3] = el(0, 0, 0, 0, "w0");
    prog[4] = bgb(1);
    prog[5] = repb(3);
    load_prog();
    run_and_check("err_stack_overflow", SRC_UCODE);

    clear_prog();
    prog[0] = el(0, 0, 0, 0, "w0");
    prog[1] = bge();
    load_prog();
    run_and_check("err_underflow_empty", SRC_UCODE);

    clear_prog();
    prog[0] = bgb(1);
    prog[1] = el(0, 0, 0, 0, "w0");
    prog[2] = repe();
    load_prog();
    run_and_check("err_underflow_wrong_kind", SRC_UCODE);

    for (int i = 0; i < UCODE_DEPTH; i++) prog[i] = el(0, 0, 0, 0, "w0");
    load_prog();
    set_groups(1, 1, 0);
    run_and_check("err_pc_past_store", SRC_UCODE);

    clear_prog();
    prog[62] = el(0, 0, 0, 0, "w0");
    prog[63] = bgb(1);
    for (int i = 0; i < 62; i++) prog[i] = {4'h6, 44'd0};
    load_prog();
    run_and_check("err_pc_loop_body_past_store", SRC_UCODE);

    load_repeat_program();
    set_groups(2, 2, 1, 2, 1);
    run_and_check("err_step_budget", SRC_UCODE, ALG_MARCH_CM, 20);
    run_and_check("budget_exact", SRC_UCODE, ALG_MARCH_CM, 2 + 2 * 1001);
    run_and_check("budget_one_short", SRC_UCODE, ALG_MARCH_CM, 2 + 2 * 1001 - 1);
    run_and_check("budget_zero", SRC_UCODE, ALG_MARCH_CM, 0);

    sel_empty = 1;
    run_and_check("err_no_instance", SRC_UCODE);
    sel_empty = 0;

    // ABORT IN ERROR ENDINGS
    // An ABORT in any cycle of a run with an empty selection changes nothing.
    begin_case("no_instance_abort_ignored");
    begin
      int unsigned clean_cycles;
      sel_empty = 1;
      mode.src  = SRC_UCODE;
      do_run();
      clean_cycles = run_cycles;
      abort_sweep(1, clean_cycles, ERR_NO_INSTANCE, 1'b0);
      sel_empty = 0;
    end
    end_case();

    // After errors 1 to 5 an ABORT in the drain sets aborted, keeps the code and
    // leaves done where it was. In the cycle in which done rises it does nothing.
    clear_prog();
    prog[0] = el(0, 0, 0, 0, "w0");
    prog[1] = {4'h9, 44'd0};
    load_prog();
    set_groups(1, 4, 2);
    begin_case("error_drain_abort");
    begin
      int unsigned clean_cycles;
      mode.src = SRC_UCODE;
      do_run();
      clean_cycles = run_cycles;
      check(run_err == ERR_ILLEGAL_OPCODE && !run_aborted, "reference run");
      abort_sweep(clean_cycles - DRAIN, clean_cycles, ERR_ILLEGAL_OPCODE, 1'b1);
    end
    end_case();

    // PER-GROUP STATE
    load_repeat_program();
    set_groups(1, 2, 1);
    begin_case("budget_one_group_reference");
    run_against_model(SRC_UCODE, ALG_MARCH_CM, STEP_BUDGET_RESET);
    check(run_steps == 2004, $sformatf("steps %0d, expected 2004", run_steps));
    end_case();

    set_groups(2, 2, 1, 5, 3);
    begin_case("budget_per_group");
    run_against_model(SRC_UCODE, ALG_MARCH_CM, 2004);
    check(run_err == ERR_NONE, $sformatf("error code %0d with a budget of one group", run_err));
    check(run_grp_next == 1, "second group not run");
    check(run_steps == 2 * 2004, $sformatf("steps %0d, expected %0d", run_steps, 2 * 2004));
    end_case();

    // A group count carried over from the first group would stop the second one early.
    begin_case("budget_below_run_total");
    run_against_model(SRC_UCODE, ALG_MARCH_CM, 2 * 2004 - 1);
    check(run_err == ERR_NONE && run_steps == 2 * 2004, "second group stopped by the budget");
    end_case();

    clear_prog();
    prog[0] = el(0, 0, 0, 0, "w0");
    prog[1] = bgb((1 << PAT_WALK_ONES) | (1 << PAT_LFSR), 2);
    prog[2] = el(0, 0, 0, 0, "w0,r0");
    prog[3] = bge();
    prog[4] = el(0, 0, 0, 0, "r0");
    prog[5] = fin();
    load_prog();
    set_groups(2, 4, 2, 4, 2);
    begin_case("lfsr_reseed_per_group");
    run_against_model(SRC_UCODE, ALG_MARCH_CM, STEP_BUDGET_RESET);
    begin
      slot_t issued[$];
      logic [31:0] word;
      int unsigned half;
      foreach (run_slots[i]) begin
        if (run_slots[i] != SLOT_IDLE && !run_slots[i].clear) issued.push_back(run_slots[i]);
      end
      half = issued.size() / 2;
      check(issued.size() == 2 * (4 + 4 * 4 * 2 + 4), $sformatf("%0d slots", issued.size()));
      for (int i = 0; i < int'(half); i++) begin
        if (issued[i].bg.lfsr != issued[half+i].bg.lfsr) begin
          check(
              0, $sformatf(
              "slot %0d of the groups: lfsr %h and %h", i, issued[i].bg.lfsr, issued[half+i].bg.lfsr
              ));
          break;
        end
      end

      // seed, one step per iteration, four iterations
      word = LFSR_SEED;
      check(issued[0].bg.lfsr == word && issued[half].bg.lfsr == word, "first slot not seeded");
      for (int n = 0; n < 4; n++) word = lfsr_step(word);
      check(issued[half-1].bg.lfsr == word && issued[2*half-1].bg.lfsr == word,
            "word after the loop");
    end
    end_case();

    // The first group leaves three frames and a checkerboard background behind.
    clear_prog();
    prog[0] = el(0, 0, 0, 0, "w0");
    prog[1] = bgb(1 << PAT_CHECKER);
    prog[2] = repb(1);
    prog[3] = repb(0);
    prog[4] = el(0, 0, 0, 0, "r0");
    prog[5] = fin();
    load_prog();
    set_groups(2, 3, 2, 6, 3);
    run_and_check("group_starts_clean", SRC_UCODE);

    // BUILT-IN ALGORITHMS
    begin_case("rom_listing");
    foreach (rom_model[i]) begin
      check(rom_model[i] == spec_rom_word(i), $sformatf("model entry %0d", i));
    end
    for (int i = 0; i <= ROM_LAST; i++) begin
      @(negedge clk);
      rom_addr = PC_W'(i);
      @(negedge clk);
      check(rom_word == spec_rom_word(i), $sformatf(
            "entry %0d: %h, listing %h", i, rom_word, spec_rom_word(i)));
    end
    for (int a = 0; a < 8; a++) begin
      rom_alg = builtin_alg_e'(a);
      #1;
      check(32'(rom_alg_start) == alg_base[a], $sformatf("entry point of algorithm %0d", a));
    end
    check(32'(rom_last_pc) == ROM_LAST, "last entry");
    end_case();

    set_groups(2, 40, 6, 16, 4);
    run_and_check("builtin_set", SRC_BUILTIN_SET);
    set_groups(1, 24, 5);
    run_and_check("builtin_march_cm", SRC_BUILTIN_ONE, ALG_MARCH_CM);
    run_and_check("builtin_march_raw", SRC_BUILTIN_ONE, ALG_MARCH_RAW);
    run_and_check("builtin_checker", SRC_BUILTIN_ONE, ALG_CHECKER);
    run_and_check("builtin_addr_dec", SRC_BUILTIN_ONE, ALG_ADDR_DEC);

    // ABORT AND RESTART
    set_groups(2, 256, 8, 100, 7);
    run_and_check("restart_reference", SRC_BUILTIN_SET);
    compact(ref_stream);
    ref_cycles = run_cycles;

    // Aborts 1 and 2 land while the run is still starting and choosing its group.
    for (int a = 0; a < 5; a++) begin
      int unsigned at;
      at = (a < 3) ? a + 1 : ((a == 3) ? 777 : 5000 + 17);
      begin_case($sformatf("abort_at_%0d", at));
      abort_at = at;
      do_run();
      check_stream(0);
      check(run_aborted && run_err == ERR_NONE, "not aborted");
      begin
        int issued_after;
        issued_after = 0;
        for (int i = int'(at) - 1; i < run_slots.size(); i++)
        if (run_slots[i] != SLOT_IDLE) issued_after++;
        check(issued_after == 0, "slots issued after abort");
      end
      abort_at = 0;
      end_case();

      begin_case($sformatf("restart_after_abort_%0d", at));
      rerun_against_reference("the first run");
      check(!run_aborted && run_err == ERR_NONE, "status");
      end_case();
    end

    begin_case("restart_after_error");
    clear_prog();
    prog[0] = el(0, 0, 0, 0, "w0");
    prog[1] = repe();
    load_prog();
    mode.src = SRC_UCODE;
    do_run();
    check(run_err == ERR_STACK_UNDERFLOW, "error run");
    mode.src = SRC_BUILTIN_SET;
    rerun_against_reference("the first run");
    check(run_err == ERR_NONE, "error code not cleared");
    end_case();

    // HOLD
    for (int h = 0; h < 3; h++) begin
      int unsigned pct;
      pct = (h == 0) ? 5 : ((h == 1) ? 30 : 70);
      begin_case($sformatf("hold_%0d_percent_builtin", pct));
      hold_pct  = pct;
      rng_state = 32'hC0FF_EE00 + h;
      mode.src  = SRC_BUILTIN_SET;
      do_run();
      compact(cmp_stream);
      check(cmp_stream == ref_stream, "stream with holds removed differs");
      check(run_err == ERR_NONE && !run_aborted, "status");
      hold_pct = 0;
      end_case();
    end

    clear_prog();
    prog[0]  = bgb('b0011_0001, 2);
    prog[1]  = repb(2);
    prog[2]  = el(0, 0, 0, 0, "w0", 2);
    prog[3]  = pause(3);
    prog[4]  = bgb('b1000_0010);
    prog[5]  = el(1, 1, 1, 0, "r1,w1");
    prog[6]  = bge();
    prog[7]  = repe();
    prog[8]  = bge();
    prog[9]  = el(0, 0, 2, 1, "r0");
    prog[10] = fin();
    load_prog();
    // The stub's group delay counts held cycles too, so equality needs an immediate next group.
    set_groups(3, 5, 3, 3, 2, 6, 3);
    grp_delay = 0;
    run_and_check("hold_reference_ucode", SRC_UCODE);
    compact(ref_stream);
    begin_case("hold_random_ucode");
    hold_pct  = 40;
    rng_state = 32'h0BAD_CAFE;
    do_run();
    compact(cmp_stream);
    check(cmp_stream == ref_stream, "stream with holds removed differs");
    hold_pct = 0;
    end_case();
    hold_pct  = 25;
    grp_delay = 2;
    rng_state = 32'h5EED_0001;
    run_and_check("hold_random_ucode_against_model", SRC_UCODE);
    hold_pct  = 0;
    grp_delay = 0;

    // RESET DURING A PAUSE, START IN THE FIRST CYCLE AFTER IT
    clear_prog();
    prog[0] = el(0, 0, 0, 0, "w1");
    prog[1] = bgb('b1000_0000);
    prog[2] = pause(1000);
    prog[3] = el(0, 0, 0, 0, "r1");
    prog[4] = bge();
    prog[5] = fin();
    load_prog();
    set_groups(1, 8, 3);
    run_and_check("reset_reference", SRC_UCODE);
    compact(ref_stream);
    ref_cycles = run_cycles;
    begin_case("reset_in_pause_then_start");
    start_pulse();
    repeat (200) @(negedge clk);
    check(dut.pause_active_r, "pause not reached");
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    check(!busy && slot == SLOT_IDLE && !done_pulse, "reset did not stop the run");
    rst_n = 1'b1;
    rerun_against_reference("the reference run after power-up");
    check(stray_run_starts == 0, $sformatf("%0d run starts without a START", stray_run_starts));
    end_case();

    // MARCH C- TARGET
    begin
      int unsigned n;
      n = 4096;
      set_groups(1, n, 12);
      run_and_check("march_cm_4096_stream", SRC_BUILTIN_ONE, ALG_MARCH_CM);
      begin_case("march_cm_4096_cycles");
      check(run_cycles <= 10 * n + 64, $sformatf("%0d cycles > %0d", run_cycles, 10 * n + 64));
      $display("  March C- N=%0d: %0d cycles start to done (limit %0d)", n, run_cycles,
               10 * n + 64);
      end_case();
    end

    begin_case("element_gap");
    check(max_plain_gap <= 2, $sformatf("gap %0d", max_plain_gap));
    $display("  largest idle gap between plain consecutive elements: %0d", max_plain_gap);
    end_case();


    // TRANSPARENT RUNS
    trans_run = 1;

    // Every instruction class in both passes, two groups
    clear_prog();
    prog[0]  = el(0, 0, 0, 0, "r0,w1");
    prog[1]  = el(0, 1, 1, 0, "n1,i0,w0,r0");
    prog[2]  = bgb((1 << PAT_CHECKER) | (1 << PAT_WALK_ONES), 1);
    prog[3]  = el(1, 0, 0, 0, "r0,w1,r1,i0,i1,w0", 2);
    prog[4]  = el(0, 0, 0, 0, "i0,n0");
    prog[5]  = bge();
    prog[6]  = repb(1);
    prog[7]  = el(0, 0, 2, 1, "r0,w1,w0");
    prog[8]  = repe();
    prog[9]  = el(0, 0, 0, 0, "r0,w1");
    prog[10] = pause(3);
    prog[11] = el(1, 0, 0, 0, "r1,i1,w0");
    prog[12] = el(0, 0, 0, 0, "i0,i1");
    prog[13] = fin();
    load_prog();
    set_groups(2, 6, 3, 5, 3);
    run_and_check("transparent_all_classes", SRC_UCODE);
    begin_case("transparent_stream_by_hand");
    begin
      string got, want;
      int last_read;
      bit turn_ok;
      clear_prog();
      prog[0] = el(0, 0, 0, 0, "r0,w1");
      prog[1] = el(0, 0, 0, 0, "n1,w0");
      prog[2] = el(0, 0, 0, 0, "i0");
      prog[3] = fin();
      load_prog();
      set_groups(1, 2, 1);
      mode             = '0;
      mode.src         = SRC_UCODE;
      mode.transparent = 1'b1;
      do_run();
      // pass, kind, polarity, first, advance and operation of every access and end slot
      got       = "";
      last_read = -1;
      turn_ok   = 1;
      foreach (run_slots[i]) begin
        tmode_e tmode;
        op_kind_e kind;
        tmode = run_slots[i].tmode;
        kind  = run_slots[i].kind;
        if (run_slots[i].clear || (kind == OP_IDLE && tmode != TM_CHECK && tmode != TM_CLOSE))
          continue;
        got = {got, $sformatf("%0d", tmode)};
        case (kind)
          OP_WRITE: got = {got, "w"};
          OP_READ: got = {got, "r"};
          OP_READ_NCMP: got = {got, "n"};
          default: got = {got, "-"};
        endcase
        got = {got, $sformatf("%0d", run_slots[i].pol)};
        if (run_slots[i].first) got = {got, "F"};
        if (run_slots[i].advance) got = {got, "A"};
        got = {got, $sformatf("%0d ", run_slots[i].tag.op)};
        if (tmode == TM_TEST && kind == OP_WRITE && last_read >= 0 &&
            i - last_read != int'(GAP_TB) + 1)
          turn_ok = 0;
        last_read = (kind == OP_READ || kind == OP_READ_NCMP) ? i : -1;
      end
      want = {"1r0FA0 1r0A0 ", "2r0F0 2w1A1 2r00 2w1A1 2n1F0 2w0A1 2n10 2w0A1 3-00 "};
      check(got == want, $sformatf("stream %s, expected %s", got, want));
      check(turn_ok, "write not G + 1 cycles after its read");
      check(run_err == ERR_NONE && run_steps == 8, $sformatf(
            "error %0d, steps %0d", run_err, run_steps));
    end
    end_case();

    // Holds change nothing but the timing
    hold_pct  = 30;
    rng_state = 32'h7A11_0001;
    clear_prog();
    prog[0] = el(0, 0, 0, 0, "r0,w1,r1,w0", 1);
    prog[1] = bgb(1 << PAT_LFSR);
    prog[2] = el(1, 1, 0, 0, "r0,w1");
    prog[3] = pause(5);
    prog[4] = el(1, 1, 0, 0, "r1,w0");
    prog[5] = bge();
    prog[6] = fin();
    load_prog();
    grp_delay = 2;
    set_groups(3, 7, 3, 4, 2, 9, 4);
    run_and_check("transparent_hold_three_groups", SRC_UCODE);
    hold_pct  = 0;
    grp_delay = 0;

    // Program rules, each before any slot of a test pass
    begin
      string names[17];
      err_code_e codes[17];
      names = '{"rule7_write_first", "rule7_after_idle", "rule7_over_rule8", "rule8_read_first",
                "rule8_after_write", "rule8_ignored_read", "rule9_end", "rule9_bg_begin",
                "rule9_bg_end", "rule9_rep_begin", "rule9_rep_end", "illegal_before_rule9",
                "underflow_before_rule9", "rule8_second_group_pass", "rule7_builtin_set",
                "rule7_march_cm", "rule7_checker"};
      codes = '{ERR_T_FIRST_OP, ERR_T_FIRST_OP, ERR_T_FIRST_OP, ERR_T_READ_POL, ERR_T_READ_POL,
                ERR_T_READ_POL, ERR_T_STATE, ERR_T_STATE, ERR_T_STATE, ERR_T_STATE, ERR_T_STATE,
                ERR_ILLEGAL_OPCODE, ERR_STACK_UNDERFLOW, ERR_T_READ_POL, ERR_T_FIRST_OP,
                ERR_T_FIRST_OP, ERR_T_FIRST_OP};
      for (int c = 0; c < 17; c++) begin
        prog_src_e src;
        builtin_alg_e alg;
        clear_prog();
        src = SRC_UCODE;
        alg = ALG_MARCH_CM;
        case (c)
          0: prog[0] = el(0, 0, 0, 0, "w0,r0");
          1: prog[0] = el(0, 0, 0, 0, "i0,w1,r1");
          2: begin
            prog[0] = el(0, 0, 0, 0, "r0,w1");
            prog[1] = el(0, 0, 0, 0, "w0,r1");
          end
          3: prog[0] = el(0, 0, 0, 0, "r1");
          4: prog[0] = el(0, 0, 0, 0, "r0,w1,r0");
          5: begin
            prog[0] = el(0, 0, 0, 0, "r0,w1");
            prog[1] = el(0, 0, 0, 0, "n0,w0");
          end
          6: prog[0] = el(0, 0, 0, 0, "r0,w1");
          7: begin
            prog[0] = el(0, 0, 0, 0, "r0,w1");
            prog[1] = bgb(1);
          end
          8: begin
            prog[0] = bgb(1);
            prog[1] = el(0, 0, 0, 0, "r0,w1");
            prog[2] = bge();
          end
          9: begin
            prog[0] = el(0, 0, 0, 0, "r0,w1");
            prog[1] = repb(0);
          end
          10: begin
            prog[0] = repb(1);
            prog[1] = el(0, 0, 0, 0, "r0,w1");
            prog[2] = repe();
          end
          11: begin
            prog[0] = el(0, 0, 0, 0, "r0,w1");
            prog[1] = {4'h9, 44'd0};
          end
          12: begin
            prog[0] = el(0, 0, 0, 0, "r0,w1");
            prog[1] = bge();
          end
          13: begin
            // the first loop iteration passes, the second enters with the wrong state
            prog[0] = repb(1);
            prog[1] = el(0, 0, 0, 0, "r0,w1,r1");
            prog[2] = el(0, 0, 0, 0, "n1,w0");
            prog[3] = el(0, 0, 0, 0, "r1,w0");
            prog[4] = repe();
          end
          14: src = SRC_BUILTIN_SET;
          15: src = SRC_BUILTIN_ONE;
          default: begin
            src = SRC_BUILTIN_ONE;
            alg = ALG_CHECKER;
          end
        endcase
        load_prog();
        set_groups(2, 5, 3, 4, 2);
        begin_case({"transparent_", names[c]});
        run_against_model(src, alg, STEP_BUDGET_RESET);
        check(run_err == codes[c], $sformatf("error %0d, specified %0d", run_err, codes[c]));
        foreach (run_slots[i]) begin
          if (run_slots[i].tmode == TM_TEST || run_slots[i].kind == OP_WRITE) begin
            check(0, $sformatf("slot %h issued before the rule error", run_slots[i]));
            break;
          end
        end
        end_case();
      end
    end

    // PAUSE with either state
    clear_prog();
    prog[0] = el(0, 0, 0, 0, "r0,w1");
    prog[1] = pause(6);
    prog[2] = el(1, 0, 0, 0, "r1,w0");
    prog[3] = pause(2);
    prog[4] = fin();
    load_prog();
    set_groups(1, 4, 2);
    run_and_check("transparent_pause_either_state", SRC_UCODE);

    // Built-in transparent March C-, reserved algorithms
    set_groups(2, 24, 5, 7, 3);
    run_and_check("transparent_builtin_march_cm", SRC_BUILTIN_ONE, ALG_TRANS_MARCH_CM);
    begin_case("transparent_builtin_entries");
    begin
      int unsigned low, high;
      low  = 64;
      high = 0;
      foreach (run_slots[i]) begin
        if (run_slots[i].kind != OP_IDLE) begin
          if (32'(run_slots[i].tag.pc) < low) low = 32'(run_slots[i].tag.pc);
          if (32'(run_slots[i].tag.pc) > high) high = 32'(run_slots[i].tag.pc);
        end
      end
      check(low == 1 && high == 5 && run_pc == 6, $sformatf(
            "entries %0d to %0d, pc %0d", low, high, run_pc));
      check(run_steps == 2 * 2 * 6, $sformatf("steps %0d", run_steps));
    end
    end_case();
    for (int a = 5; a < 8; a++) begin
      run_and_check($sformatf("transparent_reserved_alg_%0d", a), SRC_BUILTIN_ONE,
                    builtin_alg_e'(a));
      begin_case($sformatf("transparent_reserved_alg_%0d_code", a));
      check(run_err == ERR_PC_RANGE && run_steps == 0, $sformatf("error %0d", run_err));
      end_case();
    end

    // Step budget per pass: six instructions a pass
    set_groups(1, 8, 3);
    for (int b = 5; b <= 7; b++) begin
      run_and_check($sformatf("transparent_budget_%0d", b), SRC_BUILTIN_ONE, ALG_TRANS_MARCH_CM, b);
      begin_case($sformatf("transparent_budget_%0d_result", b));
      check(run_err == ((b == 5) ? ERR_STEP_BUDGET : ERR_NONE), $sformatf("error %0d", run_err));
      check(run_steps == ((b == 5) ? 5 : 12), $sformatf("steps %0d", run_steps));
      if (b == 5) begin
        foreach (run_slots[i]) begin
          if (run_slots[i].tmode == TM_TEST) begin
            check(0, "test pass slot after a budget error in the prediction pass");
            break;
          end
        end
      end
      end_case();
    end

    // HELD ABORT
    begin
      int first_test, element_end[3];
      slot_t want[$];
      clear_prog();
      prog[0] = el(0, 0, 0, 0, "r0,w1");
      prog[1] = el(0, 0, 0, 0, "r1,w0");
      prog[2] = el(1, 0, 0, 0, "r0");
      prog[3] = fin();
      load_prog();
      set_groups(1, 16, 4);
      run_and_check("held_abort_reference", SRC_UCODE);

      // positions of the clean run: first test pass slot, end of each test element
      first_test = -1;
      foreach (run_slots[i]) begin
        if (run_slots[i].tmode == TM_TEST) begin
          if (first_test < 0) first_test = i;
          if (run_slots[i].advance && run_slots[i].tag.pc <= 2) begin
            element_end[2'(run_slots[i].tag.pc)] = i;
          end
        end
      end

      for (int c = 0; c < 6; c++) begin
        int at, upto;
        string name;
        case (c)
          0: begin
            at = first_test - 20;
            name = "prediction";
            upto = -1;
          end
          1: begin
            at = first_test + 20;
            name = "first_element";
            upto = 1;
          end
          2: begin
            at = element_end[1] - 30;
            name = "second_element";
            upto = 1;
          end
          3: begin
            at = element_end[2] - 5;
            name = "last_element";
            upto = 2;
          end
          4: begin
            at = element_end[1] + 1;
            name = "first_slot_of_last_element";
            upto = 2;
          end
          default: begin
            at = first_test + 20;
            name = "second_abort";
            upto = 1;
            abort_at2 = element_end[0] + 10;
          end
        endcase
        // slot run_slots[i] is built in cycle i + 1
        abort_at = at + 1;
        begin_case({"held_abort_", name});
        do_run();
        abort_at  = 0;
        abort_at2 = 0;
        check(run_aborted && run_err == ERR_NONE, $sformatf(
              "error %0d, aborted %0d", run_err, run_aborted));
        // expected: the model's slots up to the end of the element named, then the close slot
        want.delete();
        foreach (exp_slots[i]) begin
          if (exp_turn[i]) continue;
          if (exp_slots[i].tmode == TM_TEST && int'(exp_slots[i].tag.pc) > upto) break;
          if (exp_slots[i].tmode == TM_CHECK) break;
          want.push_back(exp_slots[i]);
        end
        begin
          slot_t got[$];
          int close_at, last_access;
          got.delete();
          close_at    = -1;
          last_access = -1;
          foreach (run_slots[i]) begin
            slot_t s;
            s = run_slots[i];
            if (s.clear || s == SLOT_IDLE) continue;
            if (s.tmode == TM_CLOSE) close_at = i;
            if (s.kind == OP_IDLE && (s.tmode == TM_TEST || s.tmode == TM_CLOSE)) continue;
            got.push_back(s);
            last_access = i;
          end
          if (upto < 0) begin
            check(close_at < 0, "close slot after an ABORT in the prediction pass");
            check(last_access < at, "slot issued after the ABORT");
            foreach (got[i]) begin
              if (got[i].tmode != TM_PREDICT) check(0, "test pass slot after the ABORT");
            end
          end else begin
            check(got == want, $sformatf("%0d slots, expected %0d", got.size(), want.size()));
            check(close_at > last_access && close_at <= last_access + 2, $sformatf(
                  "close slot at %0d, last access at %0d", close_at, last_access));
            check(run_cycles >= close_at + 2 + DRAIN && run_cycles <= close_at + 4 + DRAIN,
                  $sformatf("done %0d cycles after the close slot", run_cycles - close_at - 2));
          end
        end
        end_case();
      end
    end

    // PAUSE cut by a held ABORT
    for (int c = 0; c < 2; c++) begin
      int first_test, pause_end;
      clear_prog();
      prog[0] = el(0, 0, 0, 0, "r0,w1");
      if (c == 0) begin
        prog[1] = pause(100000);
        prog[2] = el(0, 0, 0, 0, "r1,w0");
      end else begin
        prog[1] = el(0, 0, 0, 0, "r1,w0");
        prog[2] = pause(100000);
      end
      prog[3] = el(0, 0, 0, 0, "r0");
      prog[4] = fin();
      load_prog();
      set_groups(1, 16, 4);
      mode             = '0;
      mode.src         = SRC_UCODE;
      mode.transparent = 1'b1;
      begin_case((c == 0) ? "held_abort_cuts_pause_state_one" : "held_abort_in_pause_state_zero");
      // the pause follows the test pass's first two hundred cycles
      abort_at = 400;
      do_run();
      abort_at = 0;
      first_test = -1;
      pause_end  = -1;
      foreach (run_slots[i]) begin
        if (run_slots[i].tmode == TM_TEST && first_test < 0) first_test = i;
        if (run_slots[i].tmode == TM_TEST && run_slots[i].tag.pc == 2) begin
          if (pause_end < 0) pause_end = i;
          check(c == 0, "element after the pause issued");
        end
        if (run_slots[i].tmode == TM_TEST && run_slots[i].tag.pc == 3) check(0, "last element issued");
        if (run_slots[i].tmode == TM_CLOSE) begin
          if (c == 1) check(i <= 400 + 2, $sformatf("close at %0d, ABORT at 399", i));
          if (c == 0) check(i <= 400 + 3 + 16 * int'(GAP_TB + 2), $sformatf("close at %0d", i));
        end
      end
      check(first_test > 0 && first_test < 200, "test pass not started in time");
      if (c == 0) check(pause_end >= 399 && pause_end <= 399 + 3, $sformatf(
            "element after the pause starts at %0d, ABORT at 399", pause_end));
      check(run_aborted && run_err == ERR_NONE && run_cycles < 1000, $sformatf(
            "aborted %0d, error %0d, %0d cycles", run_aborted, run_err, run_cycles));
      end_case();
    end

    // Bound of a held ABORT on transparent March C-
    begin
      int unsigned len;
      len = 64;
      set_groups(1, len, 6);
      run_and_check("held_abort_march_reference", SRC_BUILTIN_ONE, ALG_TRANS_MARCH_CM);
      for (int unsigned at = 5 * len; at < (5 + 9 + 4 * GAP_TB) * len; at += 37) begin
        int unsigned bound;
        bound = 2 * (2 + GAP_TB) * len + 64;
        abort_at = at;
        begin_case($sformatf("held_abort_march_at_%0d", at));
        do_run();
        abort_at = 0;
        check(run_aborted && run_err == ERR_NONE, "not aborted");
        check(run_cycles - at <= bound, $sformatf(
              "done %0d cycles after the ABORT, bound %0d", run_cycles - at, bound));
        foreach (run_slots[i]) begin
          if (run_slots[i].tmode == TM_CHECK) check(0, "check slot after an ABORT");
        end
        end_case();
      end
    end

    // Transparent March C- cycle budget
    begin
      int unsigned n, limit;
      n = 4096;
      limit = (5 + 9 + 4 * GAP_TB) * n + 128;
      set_groups(1, n, 12);
      run_and_check("transparent_march_cm_4096_stream", SRC_BUILTIN_ONE, ALG_TRANS_MARCH_CM);
      begin_case("transparent_march_cm_4096_cycles");
      check(run_cycles <= limit, $sformatf("%0d cycles > %0d", run_cycles, limit));
      $display("  transparent March C- N=%0d G=%0d: %0d cycles start to done (limit %0d)", n,
               GAP_TB, run_cycles, limit);
      end_case();
    end

    // Normal runs after transparent ones
    trans_run = 0;
    set_groups(1, 24, 5);
    run_and_check("normal_alg4_entries", SRC_BUILTIN_ONE, ALG_TRANS_MARCH_CM);
    run_and_check("normal_reserved_alg_6", SRC_BUILTIN_ONE, builtin_alg_e'(6));
    run_and_check("normal_after_transparent", SRC_BUILTIN_SET);

    $display("  shortest wait from last slot to done: %0d cycles (drain %0d)", min_drain, DRAIN);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
