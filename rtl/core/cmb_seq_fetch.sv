// Instruction prefetch from the microcode store or the algorithm ROM, with the decode register.
module cmb_seq_fetch
  import cmb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  prog_src_e                  i_src,
    input  builtin_alg_e               i_alg,
    input  logic                       i_run,           // sequential prefetch enabled
    input  logic                       i_step,          // pipeline not held
    input  logic                       i_restart,       // fetch from the program entry
    input  logic                       i_redirect,      // fetch from a loop body
    input  logic         [     PC_W:0] i_redirect_pc,
    input  logic                       i_consume,
    input  logic                       i_ucode_we,
    input  logic         [   PC_W-1:0] i_ucode_addr,
    input  logic         [INSTR_W-1:0] i_ucode_wdata,
    output logic                       o_dec_valid,
    output logic         [   PC_W-1:0] o_dec_pc,
    output logic         [INSTR_W-1:0] o_dec_instr,
    output opcode_e                    o_dec_opcode,
    output logic                       o_dec_pc_err,    // fetched past the program
    output logic                       o_dec_illegal,
    output logic                       o_dec_final,     // END that finishes the program
    output pattern_e                   o_dec_first_pat, // lowest pattern of a BG_BEGIN mask

    // element facts for transparent runs
    output logic       o_dec_has_cmp,   // has a compare read
    output logic       o_dec_not_read,  // first operation that is not idle is no read
    output logic [1:0] o_dec_pol_ok,    // reads match the state, entered with state 0 or 1
    output logic       o_dec_writes,
    output logic       o_dec_write_pol  // polarity of the last write
);

  // SOURCE SELECT
  logic               src_rom;
  logic [   PC_W-1:0] alg_start;
  logic [   PC_W-1:0] rom_last_pc;
  logic [INSTR_W-1:0] rom_rdata;
  logic [INSTR_W-1:0] ram_rdata;
  logic [INSTR_W-1:0] rdata;
  logic [   PC_W-1:0] start_pc;

  assign src_rom  = (i_src != SRC_UCODE);
  assign start_pc = (i_src == SRC_BUILTIN_ONE) ? alg_start : '0;
  assign rdata    = src_rom ? rom_rdata : ram_rdata;

  // PIPELINE STATE
  logic [PC_W:0] fetch_pc_r;
  logic          f_valid_r;
  // The top bit only marks a fetch past the store and is carried by f_err_r.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PC_W:0] f_pc_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          f_err_r;
  logic          dec_valid_r;

  logic          d_ready;
  logic          f_ready;
  logic          issue;
  logic [PC_W:0] read_pc;
  logic          in_range;
  logic          ram_ce;
  logic          rom_ce;

  always_comb begin
    d_ready = !dec_valid_r || i_consume;
    f_ready = !f_valid_r || d_ready;

    read_pc = fetch_pc_r;
    issue   = 1'b0;
    if (i_restart) begin
      read_pc = {1'b0, start_pc};
      issue   = 1'b1;
    end else if (i_redirect) begin
      read_pc = i_redirect_pc;
      issue   = 1'b1;
    end else if (i_run && i_step && f_ready) begin
      issue = 1'b1;
    end

    in_range = src_rom ? (read_pc <= {1'b0, rom_last_pc}) : !read_pc[PC_W];
    rom_ce   = issue && src_rom && in_range;
    ram_ce   = i_ucode_we || (issue && !src_rom && in_range);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_pc_r  <= '0;
      f_valid_r   <= 1'b0;
      f_pc_r      <= '0;
      f_err_r     <= 1'b0;
      dec_valid_r <= 1'b0;
    end else if (i_restart || i_redirect) begin
      fetch_pc_r  <= read_pc + 1'b1;
      f_valid_r   <= 1'b1;
      f_pc_r      <= read_pc;
      f_err_r     <= !in_range;
      dec_valid_r <= 1'b0;
    end else if (!i_run) begin
      f_valid_r   <= 1'b0;
      dec_valid_r <= 1'b0;
    end else if (i_step) begin
      if (d_ready) begin
        dec_valid_r <= f_valid_r;
      end
      if (f_ready) begin
        fetch_pc_r <= fetch_pc_r + 1'b1;
        f_valid_r  <= 1'b1;
        f_pc_r     <= fetch_pc_r;
        f_err_r    <= !in_range;
      end
    end
  end

  // DECODE
  opcode_e     opcode;
  // Each view of the fetched word reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  elem_instr_t as_elem;
  bg_instr_t   as_bg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        illegal;
  logic        final_end;
  pattern_e    first_pat;

  always_comb begin
    opcode = opcode_e'(rdata[INSTR_W-1-:OPCODE_W]);
    as_elem = elem_instr_t'(rdata);
    as_bg = bg_instr_t'(rdata);

    illegal = (rdata[INSTR_W-1-:OPCODE_W] > OPC_PAUSE)
           || (opcode == OPC_ELEMENT && as_elem.mode == AM_RESERVED)
           || (opcode == OPC_BG_BEGIN && as_bg.pat_mask == '0);

    // In the built-in set only the END of the last algorithm finishes the program.
    final_end = (opcode == OPC_END)
             && !(i_src == SRC_BUILTIN_SET && f_pc_r[PC_W-1:0] != rom_last_pc);

    first_pat = PAT_SOLID;
    for (int p = NUM_PATTERNS - 1; p >= 0; p--) begin
      if (as_bg.pat_mask[p]) begin
        first_pat = pattern_e'(p);
      end
    end
  end

  // TRANSPARENT ELEMENT FACTS
  // These depend on the word alone, so the rule checks at execution only pick
  // the entry for the current memory state.
  logic       has_cmp;
  logic       not_read;
  logic [1:0] pol_ok;
  logic       writes;
  logic       write_pol;

  always_comb begin
    logic seen_access;
    logic [1:0] state;
    has_cmp     = 1'b0;
    not_read    = 1'b0;
    pol_ok      = 2'b11;
    writes      = 1'b0;
    write_pol   = 1'b0;
    seen_access = 1'b0;
    state       = 2'b10;
    for (int j = 0; j < MAX_OPS; j++) begin
      if (OP_IDX_W'(j) <= as_elem.last_op && as_elem.ops[j].kind != OP_IDLE) begin
        if (!seen_access && as_elem.ops[j].kind == OP_WRITE) begin
          not_read = 1'b1;
        end
        seen_access = 1'b1;
        if (as_elem.ops[j].kind == OP_WRITE) begin
          writes    = 1'b1;
          write_pol = as_elem.ops[j].pol;
          state     = {2{as_elem.ops[j].pol}};
        end else begin
          has_cmp = has_cmp || (as_elem.ops[j].kind == OP_READ);
          for (int s = 0; s < 2; s++) begin
            if (as_elem.ops[j].pol != state[s]) begin
              pol_ok[s] = 1'b0;
            end
          end
        end
      end
    end
  end

  // DECODE REGISTER
  logic     [   PC_W-1:0] dec_pc_r;
  logic     [INSTR_W-1:0] dec_instr_r;
  opcode_e                dec_opcode_r;
  logic                   dec_pc_err_r;
  logic                   dec_illegal_r;
  logic                   dec_final_r;
  pattern_e               dec_first_pat_r;
  logic                   dec_has_cmp_r;
  logic                   dec_not_read_r;
  logic     [        1:0] dec_pol_ok_r;
  logic                   dec_writes_r;
  logic                   dec_write_pol_r;

  always_ff @(posedge i_clk) begin
    if (i_step && d_ready && f_valid_r) begin
      dec_pc_r        <= f_err_r ? '0 : f_pc_r[PC_W-1:0];  // a range error reads PC 0
      dec_instr_r     <= rdata;
      dec_opcode_r    <= opcode;
      dec_pc_err_r    <= f_err_r;
      dec_illegal_r   <= illegal;
      dec_final_r     <= final_end;
      dec_first_pat_r <= first_pat;
      dec_has_cmp_r   <= has_cmp;
      dec_not_read_r  <= not_read;
      dec_pol_ok_r    <= pol_ok;
      dec_writes_r    <= writes;
      dec_write_pol_r <= write_pol;
    end
  end

  assign o_dec_valid     = dec_valid_r;
  assign o_dec_pc        = dec_pc_r;
  assign o_dec_instr     = dec_instr_r;
  assign o_dec_opcode    = dec_opcode_r;
  assign o_dec_pc_err    = dec_pc_err_r;
  assign o_dec_illegal   = dec_illegal_r;
  assign o_dec_final     = dec_final_r;
  assign o_dec_first_pat = dec_first_pat_r;
  assign o_dec_has_cmp   = dec_has_cmp_r;
  assign o_dec_not_read  = dec_not_read_r;
  assign o_dec_pol_ok    = dec_pol_ok_r;
  assign o_dec_writes    = dec_writes_r;
  assign o_dec_write_pol = dec_write_pol_r;

  // STORES
  cmb_ram_sp #(
      .DEPTH(UCODE_DEPTH),
      .WIDTH(INSTR_W)
  ) u_ucode (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (i_ucode_we),
      .i_addr (i_ucode_we ? i_ucode_addr : read_pc[PC_W-1:0]),
      .i_wdata(i_ucode_wdata),
      .o_rdata(ram_rdata)
  );

  cmb_alg_rom u_rom (
      .i_clk      (i_clk),
      .i_ce       (rom_ce),
      .i_addr     (read_pc[PC_W-1:0]),
      .i_alg      (i_alg),
      .o_rdata    (rom_rdata),
      .o_alg_start(alg_start),
      .o_last_pc  (rom_last_pc)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_write_while_fetching :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ucode_we |-> !(i_run || i_restart))
  else $error("microcode written during a run");

  a_one_redirect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_restart && i_redirect))
  else $error("restart and loop redirect in one cycle");

  a_consume_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_consume |-> dec_valid_r)
  else $error("empty decode register consumed");

  a_decode_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_valid_r && !i_consume && i_run && !i_restart && !i_redirect |=> dec_valid_r
      && $stable(
      dec_pc_r
  ))
  else $error("decode register lost an instruction");
`endif

endmodule
