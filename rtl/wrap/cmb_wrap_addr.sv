// Element address counters of one memory instance, sized by its own shape.
module cmb_wrap_addr
  import cmb_pkg::*;
#(
    parameter int unsigned INST_IDX = 0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,    // slot acts on this instance
    input  logic             i_first,
    input  logic             i_advance,
    input  logic             i_dir,
    input  logic             i_order,
    input  addr_mode_e       i_mode,
    input  logic       [3:0] i_pow_bit,
    output mem_addr_t        o_addr,
    output logic             o_live      // address index inside own sequence and row in range
);

  // INSTANCE SHAPE
  localparam inst_cfg_t CFG = cmb_cfg_pkg::INST[INST_IDX];
  localparam int unsigned BANKS = int'(CFG.banks);
  localparam int unsigned ROWS = int'(CFG.rows);
  localparam int unsigned COLMUX = int'(CFG.colmux);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned COL_W = $clog2(COLMUX);
  localparam int unsigned AW = BANK_W + ROW_W + COL_W;

  // Storage widths stay at least one bit; a field of width zero sits at its
  // limit of zero, so it never moves.
  localparam int unsigned BANK_CW = (BANK_W == 0) ? 1 : BANK_W;
  localparam int unsigned ROW_CW = (ROW_W == 0) ? 1 : ROW_W;
  localparam int unsigned COL_CW = (COL_W == 0) ? 1 : COL_W;
  localparam int unsigned SEQ_W = (AW == 0) ? 1 : AW;

  localparam logic [BANK_CW-1:0] BANK_LAST = BANK_CW'(BANKS - 1);
  localparam logic [ROW_CW-1:0] ROW_LAST = ROW_CW'(ROWS - 1);
  localparam logic [COL_CW-1:0] COL_LAST = COL_CW'(COLMUX - 1);
  localparam logic [SEQ_W-1:0] SEQ_LAST = (AW == 0) ? '0 : '1;

  // Rotation steps of the 2^i barrel, taken modulo the own address width
  localparam int unsigned ROT_1 = 1 % SEQ_W;
  localparam int unsigned ROT_2 = 2 % SEQ_W;
  localparam int unsigned ROT_4 = 4 % SEQ_W;
  localparam int unsigned ROT_8 = 8 % SEQ_W;

  function automatic logic [SEQ_W-1:0] rotate_left(input logic [SEQ_W-1:0] value,
                                                   input int unsigned amount);
    return (value << amount) | (value >> (SEQ_W - amount));
  endfunction

  // Packed index to fields, {bank,row,col} column fast or {bank,col,row} row fast
  function automatic mem_addr_t unpack(input logic [SEQ_W-1:0] packed_index, input logic order);
    mem_addr_t fields;
    fields = '0;
    for (int b = 0; b < int'(COL_W); b++) begin
      fields.col[b] = order ? packed_index[ROW_W+b] : packed_index[b];
    end
    for (int b = 0; b < int'(ROW_W); b++) begin
      fields.row[b] = order ? packed_index[b] : packed_index[COL_W+b];
    end
    for (int b = 0; b < int'(BANK_W); b++) begin
      fields.bank[b] = packed_index[COL_W+ROW_W+b];
    end
    return fields;
  endfunction

  // STATE
  logic [BANK_CW-1:0] bank_r;
  logic [ROW_CW-1:0] row_r;
  logic [COL_CW-1:0] col_r;
  logic [SEQ_W-1:0] seq_r;
  logic done_r;

  logic [BANK_CW-1:0] bank_cur;
  logic [ROW_CW-1:0] row_cur;
  logic [COL_CW-1:0] col_cur;
  logic [SEQ_W-1:0] seq_cur;
  logic done_cur;

  logic [BANK_CW-1:0] bank_nxt;
  logic [ROW_CW-1:0] row_nxt;
  logic [COL_CW-1:0] col_nxt;
  logic [SEQ_W-1:0] seq_nxt;
  logic done_nxt;

  logic linear;
  logic bank_end;
  logic row_end;
  logic col_end;
  logic seq_end;
  logic lin_last;
  logic row_step;
  logic col_step;
  logic [BANK_CW-1:0] bank_stepped;
  logic [ROW_CW-1:0] row_stepped;
  logic [COL_CW-1:0] col_stepped;
  logic [SEQ_W-1:0] seq_stepped;

  logic [3:0] rot_amount;
  logic [SEQ_W-1:0] complement_index;
  logic [SEQ_W-1:0] pow2_index;
  mem_addr_t seq_addr;
  mem_addr_t lin_addr;

  // CURRENT ADDRESS INDEX
  // The first slot of an element uses the start address of its direction
  // directly, so the load costs no cycle.
  assign linear = (i_mode == AM_LINEAR);

  always_comb begin
    if (i_first) begin
      bank_cur = i_dir ? BANK_LAST : '0;
      row_cur  = i_dir ? ROW_LAST : '0;
      col_cur  = i_dir ? COL_LAST : '0;
      seq_cur  = i_dir ? SEQ_LAST : '0;
      done_cur = 1'b0;
    end else begin
      bank_cur = bank_r;
      row_cur  = row_r;
      col_cur  = col_r;
      seq_cur  = seq_r;
      done_cur = done_r;
    end
  end

  // LINEAR CASCADE
  assign bank_end = i_dir ? (bank_cur == '0) : (bank_cur == BANK_LAST);
  assign row_end = i_dir ? (row_cur == '0) : (row_cur == ROW_LAST);
  assign col_end = i_dir ? (col_cur == '0) : (col_cur == COL_LAST);
  assign lin_last = bank_end & row_end & col_end;

  assign col_step = i_order ? row_end : 1'b1;
  assign row_step = i_order ? 1'b1 : col_end;

  assign bank_stepped = bank_end ? (i_dir ? BANK_LAST : '0) : (bank_cur + (i_dir ? '1 : BANK_CW'(1)));
  assign row_stepped = row_end ? (i_dir ? ROW_LAST : '0) : (row_cur + (i_dir ? '1 : ROW_CW'(1)));
  assign col_stepped = col_end ? (i_dir ? COL_LAST : '0) : (col_cur + (i_dir ? '1 : COL_CW'(1)));

  // SEQUENCE COUNTER
  assign seq_end = i_dir ? (seq_cur == '0) : (seq_cur == SEQ_LAST);
  assign seq_stepped = seq_cur + (i_dir ? '1 : SEQ_W'(1));

  // NEXT STATE
  always_comb begin
    bank_nxt = bank_r;
    row_nxt  = row_r;
    col_nxt  = col_r;
    seq_nxt  = seq_r;
    done_nxt = done_r;
    if (i_valid) begin
      bank_nxt = bank_cur;
      row_nxt  = row_cur;
      col_nxt  = col_cur;
      seq_nxt  = seq_cur;
      done_nxt = done_cur;
      if (i_advance && !done_cur) begin
        if (linear) begin
          if (col_step) col_nxt = col_stepped;
          if (row_step) row_nxt = row_stepped;
          if (row_end && col_end) bank_nxt = bank_stepped;
          done_nxt = lin_last;
        end else begin
          seq_nxt  = seq_stepped;
          done_nxt = seq_end;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r <= '0;
      row_r  <= '0;
      col_r  <= '0;
      seq_r  <= '0;
      done_r <= 1'b1;
    end else begin
      bank_r <= bank_nxt;
      row_r  <= row_nxt;
      col_r  <= col_nxt;
      seq_r  <= seq_nxt;
      done_r <= done_nxt;
    end
  end

  // COMPLEMENT AND 2^i ORDER
  assign complement_index = (seq_cur >> 1) ^ {SEQ_W{seq_cur[0]}};

  assign rot_amount = (32'(i_pow_bit) >= AW) ? 4'd0 : i_pow_bit;

  always_comb begin
    pow2_index = seq_cur;
    if (rot_amount[0]) pow2_index = rotate_left(pow2_index, ROT_1);
    if (rot_amount[1]) pow2_index = rotate_left(pow2_index, ROT_2);
    if (rot_amount[2]) pow2_index = rotate_left(pow2_index, ROT_4);
    if (rot_amount[3]) pow2_index = rotate_left(pow2_index, ROT_8);
  end

  assign seq_addr = unpack((i_mode == AM_COMPLEMENT) ? complement_index : pow2_index, i_order);

  // ADDRESS OUT
  always_comb begin
    lin_addr = '0;
    lin_addr.bank[BANK_CW-1:0] = bank_cur;
    lin_addr.row[ROW_CW-1:0] = row_cur;
    lin_addr.col[COL_CW-1:0] = col_cur;
  end

  always_comb begin
    if (linear) begin
      o_addr = lin_addr;
      o_live = !done_cur;
    end else begin
      o_addr = seq_addr;
      o_live = !done_cur && (i_mode != AM_RESERVED) && (32'(seq_addr.row) < ROWS);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_live_row_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_live |-> (32'(o_addr.row) < ROWS))
  else $error("cmb_wrap_addr: live row out of range");

  a_live_bank_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_live |-> (32'(o_addr.bank) < BANKS))
  else $error("cmb_wrap_addr: live bank out of range");

  a_live_col_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_live |-> (32'(o_addr.col) < COLMUX))
  else $error("cmb_wrap_addr: live column out of range");

  a_first_is_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && i_first && linear) |-> o_live)
  else $error("cmb_wrap_addr: first linear slot of an element is idle");
`endif

endmodule
