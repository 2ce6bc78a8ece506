// Test wrapper of one ROM: address sweep, test/functional mux and signature register.
module cmb_rom_wrap
  import cmb_pkg::*;
#(
    parameter  int unsigned ROM_IDX = 0,
    localparam int unsigned SIG_W   = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // sweep control
    /* verilator lint_off UNUSEDSIGNAL */
    // A ROM read acts on the kind, first and advance fields alone.
    input  slot_t             i_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              i_test_mode,
    input  logic              i_run_init,   // ROM run starts, signature to its seed
    input  logic  [SIG_W-1:0] i_poly,
    output logic  [SIG_W-1:0] o_sig,
    output logic              o_swept,      // last word folded into o_sig

    // ROM port
    output logic                  o_rom_ce,
    output logic [ADDR_W_MAX-1:0] o_rom_addr,
    input  logic [DATA_W_MAX-1:0] i_rom_rdata,
    output logic                  o_rom_test_mode,

    // functional port
    input  logic                  i_fn_rom_ce,
    input  logic [ADDR_W_MAX-1:0] i_fn_rom_addr,
    output logic [DATA_W_MAX-1:0] o_fn_rom_rdata
);

  // ROM SHAPE
  localparam rom_cfg_t CFG = cmb_cfg_pkg::ROM[ROM_IDX];
  localparam int unsigned DEPTH = int'(CFG.depth);
  localparam int unsigned WIDTH = int'(CFG.width);
  localparam int unsigned READ_LAT = int'(CFG.read_lat);
  localparam int unsigned AW = clog2_min1(DEPTH);
  localparam int unsigned FOLD_WORDS = (DATA_W_MAX + SIG_W - 1) / SIG_W;
  localparam int unsigned FOLD_W = FOLD_WORDS * SIG_W;

  localparam logic [AW-1:0] ADDR_LAST = AW'(DEPTH - 1);
  localparam logic [SIG_W-1:0] SIG_SEED = '1;

  localparam logic [DATA_W_MAX-1:0] WIDTH_MASK = data_width_mask(WIDTH);

  function automatic logic [SIG_W-1:0] fold(input logic [DATA_W_MAX-1:0] data);
    logic [FOLD_W-1:0] padded;
    logic [ SIG_W-1:0] folded;
    padded = FOLD_W'(data);
    folded = '0;
    for (int unsigned k = 0; k < FOLD_WORDS; k++) folded ^= padded[k*SIG_W+:SIG_W];
    return folded;
  endfunction

  // MODE REGISTER
  logic test_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_mode_r <= 1'b0;
    end else begin
      test_mode_r <= i_test_mode;
    end
  end

  // ADDRESS SWEEP
  // The counter loads at the first slot and closes after the last word, so
  // slots past the own depth leave the ROM idle.
  logic          read;
  logic [AW-1:0] addr_now;
  logic          addr_at_last;
  logic          open_r;
  logic [AW-1:0] next_addr_r;
  logic          ce_r;
  logic          last_r;
  logic [AW-1:0] addr_r;

  assign read = test_mode_r && (i_slot.kind == OP_READ_NCMP) && (i_slot.first || open_r);
  assign addr_now = i_slot.first ? '0 : next_addr_r;
  assign addr_at_last = (addr_now == ADDR_LAST);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= 1'b0;
      next_addr_r <= '0;
      ce_r        <= 1'b0;
      last_r      <= 1'b0;
    end else begin
      ce_r   <= read;
      last_r <= read && addr_at_last;
      if (!test_mode_r) begin
        open_r <= 1'b0;
      end else if (read) begin
        open_r <= !(i_slot.advance && addr_at_last);
        if (i_slot.advance) begin
          next_addr_r <= addr_now + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) begin
      addr_r <= addr_now;
    end
  end

  // TEST AND FUNCTIONAL MUX
  assign o_rom_ce        = test_mode_r ? ce_r : i_fn_rom_ce;
  assign o_rom_addr      = test_mode_r ? ADDR_W_MAX'(addr_r) : i_fn_rom_addr;
  assign o_rom_test_mode = test_mode_r;
  assign o_fn_rom_rdata  = i_rom_rdata;

  // READ PIPE
  logic pipe_valid_r[READ_LAT];
  logic pipe_last_r [READ_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned i = 0; i < READ_LAT; i++) begin
        pipe_valid_r[i] <= 1'b0;
        pipe_last_r[i]  <= 1'b0;
      end
    end else begin
      pipe_valid_r[0] <= ce_r;
      pipe_last_r[0]  <= last_r;
      for (int unsigned i = 1; i < READ_LAT; i++) begin
        pipe_valid_r[i] <= pipe_valid_r[i-1];
        pipe_last_r[i]  <= pipe_last_r[i-1];
      end
    end
  end

  // FOLD
  logic             fold_valid_r;
  logic             fold_last_r;
  logic [SIG_W-1:0] fold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fold_valid_r <= 1'b0;
      fold_last_r  <= 1'b0;
    end else begin
      fold_valid_r <= pipe_valid_r[READ_LAT-1];
      fold_last_r  <= pipe_last_r[READ_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_valid_r[READ_LAT-1]) begin
      fold_r <= fold(i_rom_rdata & WIDTH_MASK);
    end
  end

  // MISR
  logic [SIG_W-1:0] sig_r;
  logic             swept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sig_r   <= SIG_SEED;
      swept_r <= 1'b0;
    end else if (i_run_init) begin
      sig_r   <= SIG_SEED;
      swept_r <= 1'b0;
    end else if (fold_valid_r) begin
      sig_r   <= {sig_r[SIG_W-2:0], 1'b0} ^ (sig_r[SIG_W-1] ? i_poly : '0) ^ fold_r;
      swept_r <= swept_r | fold_last_r;
    end
  end

  assign o_sig   = sig_r;
  assign o_swept = swept_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_test_access_in_functional :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ce_r |-> test_mode_r)
  else $error("cmb_rom_wrap %0d: test read while in functional mode", ROM_IDX);

  a_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ce_r |-> (32'(addr_r) < DEPTH))
  else $error("cmb_rom_wrap %0d: ROM address out of range", ROM_IDX);

  a_misr_steps_on_read_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_run_init && !fold_valid_r) |=> $stable(
      sig_r
  ) && $stable(
      swept_r
  ))
  else $error("cmb_rom_wrap %0d: signature moved without read data", ROM_IDX);

  a_init_not_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_run_init |-> !ce_r && !pipe_valid_r[READ_LAT-1] && !fold_valid_r)
  else $error("cmb_rom_wrap %0d: signature seeded with reads in flight", ROM_IDX);
`endif

endmodule
