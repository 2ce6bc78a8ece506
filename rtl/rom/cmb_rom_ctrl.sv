// ROM signature test: ROM wrappers, MISRs and the ROM registers.
module cmb_rom_ctrl
  import cmb_pkg::*;
#(
    localparam int unsigned NUM_ROM = cmb_cfg_pkg::NUM_ROM
) (
    input logic i_clk,
    input logic i_rst_n,

    // registers 0x0E0 to 0x0FF
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // run state
    input  logic                i_run_busy,
    input  logic                i_rom_run,     // a ROM run is in progress
    input  logic                i_run_start,   // START of any run accepted
    input  logic                i_done_pulse,  // the run ends
    input  slot_t               i_slot,        // root slot, before the fabric
    output logic                o_sel_empty,   // ROM_SEL is 0
    output logic  [DEPTH_W-1:0] o_sweep_len,   // largest depth among the selected ROMs
    output logic                o_mismatch,    // a swept ROM differs, valid with i_done_pulse

    // ROM ports
    output logic [NUM_ROM-1:0]                 o_rom_ce,
    output logic [NUM_ROM-1:0][ADDR_W_MAX-1:0] o_rom_addr,
    input  logic [NUM_ROM-1:0][DATA_W_MAX-1:0] i_rom_rdata,
    output logic [NUM_ROM-1:0]                 o_rom_test_mode,
    input  logic [NUM_ROM-1:0]                 i_fn_rom_ce,
    input  logic [NUM_ROM-1:0][ADDR_W_MAX-1:0] i_fn_rom_addr,
    output logic [NUM_ROM-1:0][DATA_W_MAX-1:0] o_fn_rom_rdata
);

  localparam int unsigned FABRIC_LAT = fabric_levels(cmb_cfg_pkg::NUM_INST);
  localparam int unsigned SIG_W = 32;
  localparam int unsigned SEL_COMBOS = 1 << NUM_ROM;
  localparam logic [SIG_W-1:0] MISR_POLY_RESET = 32'h04C1_1DB7;

  // Register offsets inside the ROM block
  localparam logic [3:0] OFS_STATUS = 4'h0;
  localparam logic [3:0] OFS_POLY = 4'h1;
  localparam logic [3:0] OFS_SEL = 4'h2;
  localparam int unsigned STATUS_DIFFER_LSB = 8;

  // Sweep length of every ROM_SEL value, the largest selected depth
  typedef logic [DEPTH_W-1:0] sweep_table_t[SEL_COMBOS];

  function automatic sweep_table_t sweep_table();
    sweep_table_t table_out;
    for (int unsigned s = 0; s < SEL_COMBOS; s++) begin
      table_out[s] = '0;
      for (int unsigned r = 0; r < NUM_ROM; r++) begin
        if (s[r] && (cmb_cfg_pkg::ROM[r].depth > table_out[s])) begin
          table_out[s] = cmb_cfg_pkg::ROM[r].depth;
        end
      end
    end
    return table_out;
  endfunction

  localparam sweep_table_t SWEEP_LEN = sweep_table();

  // RUN EVENTS
  // The run flag falls in the cycle before the done pulse, so the end is taken
  // with the flag of that cycle.
  logic rom_run_q_r;
  logic run_init;
  logic run_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rom_run_q_r <= 1'b0;
    else rom_run_q_r <= i_rom_run;
  end

  assign run_init = i_run_start && i_rom_run;
  assign run_end  = i_done_pulse && rom_run_q_r;

  // SLOT DELAY
  // The ROM wrappers see each slot FABRIC_LAT cycles after the root, as the
  // SRAM wrappers do.
  slot_t slot_r[FABRIC_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned i = 0; i < FABRIC_LAT; i++) slot_r[i] <= SLOT_IDLE;
    end else begin
      slot_r[0] <= i_slot;
      for (int unsigned i = 1; i < FABRIC_LAT; i++) slot_r[i] <= slot_r[i-1];
    end
  end

  // REGISTERS
  logic [  SIG_W-1:0]            poly_r;
  logic [NUM_ROM-1:0]            sel_r;
  logic                          sel_empty_r;  // ROM_SEL is 0
  logic [DEPTH_W-1:0]            sweep_len_r;
  logic [NUM_ROM-1:0][SIG_W-1:0] exp_r;
  logic [NUM_ROM-1:0][SIG_W-1:0] sig_r;
  logic [NUM_ROM-1:0]            status_swept_r;
  logic [NUM_ROM-1:0]            status_differ_r;

  // ROM WRAPPERS
  logic [NUM_ROM-1:0][SIG_W-1:0] misr;
  logic [NUM_ROM-1:0]            swept;

  for (genvar r = 0; r < NUM_ROM; r++) begin : g_rom
    cmb_rom_wrap #(
        .ROM_IDX(r)
    ) u_rom_wrap (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_slot         (slot_r[FABRIC_LAT-1]),
        .i_test_mode    ((i_rom_run || rom_run_q_r) && sel_r[r]),
        .i_run_init     (run_init),
        .i_poly         (poly_r),
        .o_sig          (misr[r]),
        .o_swept        (swept[r]),
        .o_rom_ce       (o_rom_ce[r]),
        .o_rom_addr     (o_rom_addr[r]),
        .i_rom_rdata    (i_rom_rdata[r]),
        .o_rom_test_mode(o_rom_test_mode[r]),
        .i_fn_rom_ce    (i_fn_rom_ce[r]),
        .i_fn_rom_addr  (i_fn_rom_addr[r]),
        .o_fn_rom_rdata (o_fn_rom_rdata[r])
    );
  end

  // SIGNATURE CHECK
  // The compare can be registered, because the last word is folded at least
  // four cycles before the done pulse.
  logic [NUM_ROM-1:0] differ_nxt;
  logic [NUM_ROM-1:0] differ_r;
  logic               mismatch_r;

  always_comb begin
    for (int unsigned r = 0; r < NUM_ROM; r++) differ_nxt[r] = swept[r] && (misr[r] != exp_r[r]);
  end

  // The mismatch flag is read with the done pulse only, and the run flag is
  // still high in the cycle before it, so the flag can leave a flop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      differ_r   <= '0;
      mismatch_r <= 1'b0;
    end else begin
      differ_r   <= differ_nxt;
      mismatch_r <= i_rom_run && (differ_nxt != '0);
    end
  end

  assign o_mismatch  = mismatch_r;
  assign o_sel_empty = sel_empty_r;
  assign o_sweep_len = sweep_len_r;

  // REQUEST REGISTER
  reg_req_t req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) req_r <= '0;
    else req_r <= i_reg_req;
  end

  // REGISTER DECODE
  reg_rsp_t                  rsp_nxt;
  reg_rsp_t                  rsp_r;
  logic                      blk_hit;
  logic     [           3:0] offset;
  logic                      sig_hit;
  logic                      exp_hit;
  logic     [ ROM_IDX_W-1:0] entry;
  logic                      entry_built;
  logic                      writable;
  logic                      run_changing;
  logic     [REG_DATA_W-1:0] read_value;
  logic                      mapped;
  logic                      write_en;

  assign blk_hit     = (req_r.addr[REG_ADDR_W-1:4] == REG_ROM_BASE[REG_ADDR_W-1:4]);
  assign offset      = req_r.addr[3:0];
  assign sig_hit     = (offset[3:2] == 2'b10);
  assign exp_hit     = (offset[3:2] == 2'b11);
  assign entry       = offset[ROM_IDX_W-1:0];
  assign entry_built = (32'(entry) < NUM_ROM);

  always_comb begin
    mapped       = 1'b1;
    writable     = 1'b0;
    run_changing = 1'b0;
    read_value   = '0;
    if (offset == OFS_STATUS) begin
      // Hidden while busy, because a ROM run shows here only a cycle after START
      if (!i_run_busy) begin
        read_value[NUM_ROM-1:0] = status_swept_r;
        read_value[STATUS_DIFFER_LSB+:NUM_ROM] = status_differ_r;
      end
    end else if (offset == OFS_POLY) begin
      read_value   = poly_r;
      writable     = 1'b1;
      run_changing = 1'b1;
    end else if (offset == OFS_SEL) begin
      read_value   = REG_DATA_W'(sel_r);
      writable     = 1'b1;
      run_changing = 1'b1;
    end else if (sig_hit) begin
      read_value = entry_built ? sig_r[entry] : '0;
    end else if (exp_hit) begin
      read_value   = entry_built ? exp_r[entry] : '0;
      writable     = 1'b1;
      run_changing = 1'b1;
    end else begin
      mapped = 1'b0;
    end
  end

  always_comb begin
    rsp_nxt = REG_RSP_NONE;
    rsp_nxt.hit = req_r.valid && blk_hit && mapped;
    rsp_nxt.err = rsp_nxt.hit && req_r.write && (!writable || (run_changing && i_run_busy));
    rsp_nxt.rdata = rsp_nxt.hit ? read_value : '0;
  end

  assign write_en = rsp_nxt.hit && req_r.write && !rsp_nxt.err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rsp_r <= REG_RSP_NONE;
    else rsp_r <= rsp_nxt;
  end

  assign o_reg_rsp = rsp_r;

  // REGISTER UPDATE
  // The selection's empty flag and sweep length follow ROM_SEL as it is
  // written, so the sequencer reads them from flops.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poly_r      <= MISR_POLY_RESET;
      sel_r       <= '1;
      sel_empty_r <= 1'b0;
      sweep_len_r <= SWEEP_LEN[SEL_COMBOS-1];
      exp_r       <= '0;
    end else if (write_en) begin
      if (offset == OFS_POLY) begin
        poly_r <= req_r.wdata;
      end
      if (offset == OFS_SEL) begin
        sel_r       <= req_r.wdata[NUM_ROM-1:0];
        sel_empty_r <= (req_r.wdata[NUM_ROM-1:0] == '0);
        sweep_len_r <= SWEEP_LEN[req_r.wdata[NUM_ROM-1:0]];
      end
      if (exp_hit && entry_built) begin
        exp_r[entry] <= req_r.wdata;
      end
    end
  end

  // RESULTS
  // A ROM whose sweep an ABORT cut short keeps its old signature and is not
  // reported swept.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sig_r           <= '0;
      status_swept_r  <= '0;
      status_differ_r <= '0;
    end else if (run_end) begin
      status_swept_r  <= swept;
      status_differ_r <= differ_r;
      for (int unsigned r = 0; r < NUM_ROM; r++) begin
        if (swept[r]) begin
          sig_r[r] <= misr[r];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_run_registers_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_busy |=> $stable(
      sel_r
  ) && $stable(
      poly_r
  ) && $stable(
      exp_r
  ))
  else $error("cmb_rom_ctrl: run-changing register written during a run");

  a_selection_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_sel_empty == (sel_r == '0)) && (o_sweep_len == SWEEP_LEN[sel_r]))
  else $error("cmb_rom_ctrl: selection flags differ from ROM_SEL");

  a_mismatch_at_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_end |-> o_mismatch == (differ_r != '0))
  else $error("cmb_rom_ctrl: mismatch flag differs from the signature check at done");

  a_err_with_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.err |-> o_reg_rsp.hit)
  else $error("cmb_rom_ctrl: error answered for an address not mapped here");

  a_test_mode_in_rom_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rom_test_mode != '0) |-> (($past(
      i_rom_run
  ) || $past(
      rom_run_q_r
  )) && ((o_rom_test_mode & ~sel_r) == '0)))
  else $error("cmb_rom_ctrl: ROM in test mode outside a ROM run or its selection");

  a_swept_only_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_end |-> (swept & ~sel_r) == '0)
  else $error("cmb_rom_ctrl: unselected ROM reported swept");

  a_mismatch_only_swept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_end |-> (differ_r & ~swept) == '0)
  else $error("cmb_rom_ctrl: differ bit on a ROM that was not swept");
`endif

endmodule
