// Proof wrapper of the fuse macro port: sense and program apart, exact pulses, one result per operation.
module cmb_fuse_port_fv
  import cmb_pkg::*;
  import cmb_fuse_pkg::*;
#(
    parameter int unsigned STIM_W = 64
) (
    input  logic              i_clk,
    input  logic [STIM_W-1:0] i_stim,
    output logic [       3:0] o_events
);

  localparam int unsigned LEN_FREE_W = 3;  // free low bits of both lengths
  localparam int unsigned LEN_W = LEN_FREE_W + 1;  // a length of 0 acts as 1
  localparam int unsigned FREE_W = 2;  // free address, bit and read data bits

  // FREE INPUTS
  // Bits are combined only to bias the random bench toward rare resets. Every
  // input sequence stays reachable for the proof. Upper bits of the lengths,
  // the address, the bit number and the read word are 0.
  logic                  rst_n;
  logic                  req_pick;
  logic                  req_pgm;
  logic [    FREE_W-1:0] req_free;
  logic [LEN_FREE_W-1:0] sense_free;
  logic [LEN_FREE_W-1:0] pulse_free;
  logic [    FREE_W-1:0] rdata_free;

  assign rst_n      = |i_stim[5:0];
  assign req_pick   = i_stim[6];
  assign req_pgm    = i_stim[7];
  assign req_free   = i_stim[9:8];
  assign sense_free = i_stim[12:10];
  assign pulse_free = i_stim[15:13];
  assign rdata_free = i_stim[17:16];

  // REQUESTER
  // A request is held with its fields until the port takes it, as the fuse
  // controller does.
  logic                         hold_r;
  logic                         hold_pgm_r;
  logic       [     FREE_W-1:0] hold_free_r;
  logic                         req_valid;
  logic                         pgm;
  logic       [     FREE_W-1:0] field;
  logic                         ready;
  logic                         accept;
  logic       [    SENSE_W-1:0] sense_len;
  logic       [    PULSE_W-1:0] pulse_len;
  logic                         rd_valid;
  fuse_read_t                   rd;
  logic                         pgm_done;
  logic       [FUSE_ADDR_W-1:0] fuse_addr;
  logic                         sense;
  logic                         pulse;
  logic       [ FUSE_BIT_W-1:0] fuse_bit;

  assign req_valid = hold_r || req_pick;
  assign pgm       = hold_r ? hold_pgm_r : req_pgm;
  assign field     = hold_r ? hold_free_r : req_free;
  assign accept    = req_valid && ready;
  assign sense_len = SENSE_W'(sense_free);
  assign pulse_len = PULSE_W'(pulse_free);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      hold_r      <= 1'b0;
      hold_pgm_r  <= 1'b0;
      hold_free_r <= '0;
    end else begin
      hold_r      <= req_valid && !ready;
      hold_pgm_r  <= pgm;
      hold_free_r <= field;
    end
  end

  // DUT
  cmb_fuse_port u_port (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_sense_len (sense_len),
      .i_pulse_len (pulse_len),
      .i_req_valid (req_valid),
      .o_req_ready (ready),
      .i_req_pgm   (pgm),
      .i_req_addr  (FUSE_ADDR_W'(field)),
      .i_req_bit   (FUSE_BIT_W'(field)),
      .o_rd_valid  (rd_valid),
      .o_rd        (rd),
      .o_pgm_done  (pgm_done),
      .o_fuse_addr (fuse_addr),
      .o_fuse_sense(sense),
      .i_fuse_rdata(FUSE_WORD_W'(rdata_free)),
      .o_fuse_pgm  (pulse),
      .o_fuse_bit  (fuse_bit)
  );

  // GHOST
  // The operation taken last with its length and fields as the request gave
  // them, the high cycles of the macro outputs so far, the word read in the
  // latest sense cycle, and the results owed for taken operations.
  logic              past_rst_n_r;
  logic              past_accept_r;
  logic              past_sense_r;
  logic              past_pulse_r;
  logic              past_read_end_r;
  logic [FREE_W-1:0] past_addr_r;
  logic [FREE_W-1:0] past_bit_r;
  logic              op_pgm_r;
  logic [ LEN_W-1:0] op_len_r;
  logic [FREE_W-1:0] op_field_r;
  logic [ LEN_W-1:0] high_r;
  logic [FREE_W-1:0] sensed_r;
  logic [       1:0] owed_reads_r;
  logic [       1:0] owed_pgms_r;
  logic [ LEN_W-1:0] op_len;
  logic              falling;
  logic              read_end;
  logic              pgm_end;
  logic              checked;  // out of reset in this and the last cycle

  always_comb begin
    op_len = pgm ? LEN_W'(pulse_free) : LEN_W'(sense_free);
    if (op_len == '0) op_len = LEN_W'(1);
  end

  assign checked  = rst_n && past_rst_n_r;
  assign falling  = (past_sense_r || past_pulse_r) && !sense && !pulse;
  assign read_end = falling && past_sense_r;
  assign pgm_end  = falling && past_pulse_r;

  always_ff @(posedge i_clk) begin
    past_rst_n_r    <= rst_n;
    past_accept_r   <= accept;
    past_sense_r    <= sense;
    past_pulse_r    <= pulse;
    past_read_end_r <= read_end;
    past_addr_r     <= fuse_addr[FREE_W-1:0];
    past_bit_r      <= fuse_bit[FREE_W-1:0];
    if (sense) sensed_r <= rdata_free;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      op_pgm_r     <= 1'b0;
      op_len_r     <= '0;
      op_field_r   <= '0;
      high_r       <= '0;
      owed_reads_r <= '0;
      owed_pgms_r  <= '0;
    end else begin
      if (accept) begin
        op_pgm_r   <= pgm;
        op_len_r   <= op_len;
        op_field_r <= field;
      end
      high_r       <= (sense || pulse) ? high_r + LEN_W'(high_r != '1) : '0;
      owed_reads_r <= owed_reads_r + 2'(accept && !pgm) - 2'(rd_valid);
      owed_pgms_r  <= owed_pgms_r + 2'(accept && pgm) - 2'(pgm_done);
    end
  end

  // Activity seen by the bench
  assign o_events = {checked && pgm_end, checked && read_end, rd_valid, accept && pgm};

  // PROPERTIES, PROOF FORM
  // Immediate assertions and single-expression properties for SymbiYosys.
  a_exclusive_f :
  assert property (@(posedge i_clk) !(sense && pulse));

  a_idle_in_reset_f :
  assert property (@(posedge i_clk)
    rst_n || (!sense && !pulse && (fuse_addr == '0) && (fuse_bit == '0)));

  a_gap_between_f :
  assert property (@(posedge i_clk)
    !checked || !((sense && past_pulse_r) || (pulse && past_sense_r)));

  a_starts_f :
  assert property (@(posedge i_clk) !checked || !past_accept_r || sense || pulse);

  a_kind_f :
  assert property (@(posedge i_clk) !rst_n || !(sense || pulse) || (pulse == op_pgm_r));

  a_fields_f :
  assert property (@(posedge i_clk) !rst_n || !(sense || pulse)
    || ((fuse_addr == FUSE_ADDR_W'(op_field_r))
    && (fuse_bit == (pulse ? FUSE_BIT_W'(op_field_r) : '0))));

  a_stable_f :
  assert property (@(posedge i_clk) !checked || !(sense || pulse) || !(past_sense_r || past_pulse_r)
    || ((fuse_addr[FREE_W-1:0] == past_addr_r) && (fuse_bit[FREE_W-1:0] == past_bit_r)));

  a_pulse_length_f :
  assert property (@(posedge i_clk) !checked || !falling || (high_r == op_len_r));

  a_pulse_bound_f :
  assert property (@(posedge i_clk) !rst_n || (high_r <= op_len_r));

  a_read_result_f :
  assert property (@(posedge i_clk) !checked || (rd_valid == past_read_end_r));

  a_read_word_f :
  assert property (@(posedge i_clk) !rst_n || !rd_valid || (rd.raw == FUSE_WORD_W'(sensed_r)));

  a_pgm_result_f :
  assert property (@(posedge i_clk) !checked || (pgm_done == pgm_end));

  a_one_result_f :
  assert property (@(posedge i_clk) !rst_n || ((owed_reads_r != 2'd3) && (owed_pgms_r <= 2'd1)
    && (!rd_valid || (owed_reads_r != '0)) && (!pgm_done || (owed_pgms_r != '0))));

`ifdef FORMAL
  // Reset in the first step, as the bench does
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!rst_n);
  end
`else
  // PROPERTIES, SIMULATION FORM
  a_exclusive :
  assert property (@(posedge i_clk) !(sense && pulse));

  a_idle_in_reset :
  assert property (@(posedge i_clk)
    !rst_n |-> !sense && !pulse && fuse_addr == '0 && fuse_bit == '0);

  a_gap_between :
  assert property (@(posedge i_clk) disable iff (!rst_n) sense || pulse |=> !(sense && $past(
      pulse
  )) && !(pulse && $past(
      sense
  )));

  a_starts :
  assert property (@(posedge i_clk) disable iff (!rst_n) accept |=> sense || pulse);

  a_kind :
  assert property (@(posedge i_clk) disable iff (!rst_n) sense || pulse |-> pulse == op_pgm_r);

  a_fields :
  assert property (@(posedge i_clk) disable iff (!rst_n) sense || pulse |->
    fuse_addr == FUSE_ADDR_W'(op_field_r) && fuse_bit == (pulse ? FUSE_BIT_W'(op_field_r) : '0));

  a_stable :
  assert property (@(posedge i_clk) disable iff (!rst_n) sense || pulse |=> (!sense && !pulse)
    || ($stable(
      fuse_addr[FREE_W-1:0]
  ) && $stable(
      fuse_bit[FREE_W-1:0]
  )));

  a_pulse_length :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    (sense || pulse) ##1 (!sense && !pulse) |-> high_r == op_len_r);

  a_pulse_bound :
  assert property (@(posedge i_clk) disable iff (!rst_n) high_r <= op_len_r);

  a_read_result :
  assert property (@(posedge i_clk) disable iff (!rst_n) rst_n |=> rd_valid == $past(read_end));

  a_read_word :
  assert property (@(posedge i_clk) disable iff (!rst_n) rd_valid |-> rd.raw == FUSE_WORD_W'(sensed_r));

  a_pgm_result :
  assert property (@(posedge i_clk) disable iff (!rst_n) rst_n |=> pgm_done == pgm_end);

  a_owed_range :
  assert property (@(posedge i_clk) disable iff (!rst_n) owed_reads_r != 2'd3 && owed_pgms_r <= 2'd1);

  a_read_owed :
  assert property (@(posedge i_clk) disable iff (!rst_n) rd_valid |-> owed_reads_r != '0);

  a_pgm_owed :
  assert property (@(posedge i_clk) disable iff (!rst_n) pgm_done |-> owed_pgms_r != '0);
`endif

endmodule
