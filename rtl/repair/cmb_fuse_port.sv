// Fuse macro port with programmed sense and pulse lengths.
module cmb_fuse_port
  import cmb_pkg::*;
  import cmb_fuse_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // timing, 0 acts as 1
    input logic [SENSE_W-1:0] i_sense_len,
    input logic [PULSE_W-1:0] i_pulse_len,

    // operation request
    input  logic                   i_req_valid,
    output logic                   o_req_ready,
    input  logic                   i_req_pgm,    // 0 reads the word, 1 programs one bit
    input  logic [FUSE_ADDR_W-1:0] i_req_addr,
    input  logic [ FUSE_BIT_W-1:0] i_req_bit,

    // results, one cycle each
    output logic       o_rd_valid,
    output fuse_read_t o_rd,
    output logic       o_pgm_done,

    // fuse macro
    output logic [FUSE_ADDR_W-1:0] o_fuse_addr,
    output logic                   o_fuse_sense,
    input  logic [FUSE_WORD_W-1:0] i_fuse_rdata,
    output logic                   o_fuse_pgm,
    output logic [ FUSE_BIT_W-1:0] o_fuse_bit
);

  logic                         active_r;
  logic                         pgm_r;
  logic       [    PULSE_W-1:0] count_r;
  logic       [FUSE_ADDR_W-1:0] addr_r;
  logic       [ FUSE_BIT_W-1:0] bit_r;
  logic                         capture_r;
  logic       [FUSE_WORD_W-1:0] raw_r;
  logic                         rd_valid_r;
  fuse_read_t                   rd_r;
  logic                         pgm_done_r;
  logic                         accept;
  logic                         last;
  logic       [    PULSE_W-1:0] length;

  // OPERATION
  // A request is taken only while the outputs are low, so every operation is
  // preceded by at least one low cycle.
  assign o_req_ready = !active_r;
  assign accept = i_req_valid && !active_r;
  assign last = active_r && (count_r == '0);

  always_comb begin
    length = i_req_pgm ? i_pulse_len : PULSE_W'(i_sense_len);
    if (length == '0) length = PULSE_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= 1'b0;
      pgm_r      <= 1'b0;
      count_r    <= '0;
      addr_r     <= '0;
      bit_r      <= '0;
      capture_r  <= 1'b0;
      rd_valid_r <= 1'b0;
      pgm_done_r <= 1'b0;
    end else begin
      capture_r  <= last && !pgm_r;
      rd_valid_r <= capture_r;
      pgm_done_r <= last && pgm_r;
      if (accept) begin
        active_r <= 1'b1;
        pgm_r    <= i_req_pgm;
        count_r  <= length - PULSE_W'(1);
        addr_r   <= i_req_addr;
        bit_r    <= i_req_pgm ? i_req_bit : '0;
      end else if (last) begin
        active_r <= 1'b0;
      end else if (active_r) begin
        count_r <= count_r - PULSE_W'(1);
      end
    end
  end

  // READ DATA
  // Sampled in the last sense cycle, decoded in the next one.
  always_ff @(posedge i_clk) begin
    if (last && !pgm_r) raw_r <= i_fuse_rdata;
    if (capture_r) rd_r <= fuse_decode(raw_r);
  end

  assign o_rd_valid   = rd_valid_r;
  assign o_rd         = rd_r;
  assign o_pgm_done   = pgm_done_r;

  // MACRO OUTPUTS
  // Gated with the reset so that a pulse ends in the cycle in which core reset
  // arrives, before its first clock edge.
  assign o_fuse_sense = active_r && !pgm_r && i_rst_n;
  assign o_fuse_pgm   = active_r && pgm_r && i_rst_n;
  assign o_fuse_addr  = addr_r & {FUSE_ADDR_W{i_rst_n}};
  assign o_fuse_bit   = bit_r & {FUSE_BIT_W{i_rst_n}};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [PULSE_W:0] high_cycles_r;
  logic [PULSE_W:0] want_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_cycles_r <= '0;
      want_cycles_r <= '0;
    end else begin
      high_cycles_r <= (o_fuse_sense || o_fuse_pgm) ? high_cycles_r + 1'b1 : '0;
      if (accept) want_cycles_r <= (PULSE_W + 1)'(length);
    end
  end

  a_sense_pgm_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_fuse_sense && o_fuse_pgm));

  a_no_direct_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_fuse_sense || o_fuse_pgm) |=> !(o_fuse_sense && !$past(
      o_fuse_sense
  )) && !(o_fuse_pgm && !$past(
      o_fuse_pgm
  )));

  a_sense_addr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fuse_sense |=> !o_fuse_sense || $stable(
      o_fuse_addr
  ));

  a_pgm_addr_bit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fuse_pgm |=> !o_fuse_pgm || ($stable(
      o_fuse_addr
  ) && $stable(
      o_fuse_bit
  )));

  a_pulse_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (high_cycles_r != '0) && !o_fuse_sense && !o_fuse_pgm |-> high_cycles_r == want_cycles_r);

  a_bit_in_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fuse_pgm |-> 32'(o_fuse_bit) < FUSE_WORD_W);

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req_pgm
  ) && $stable(
      i_req_addr
  ));
`endif

endmodule
