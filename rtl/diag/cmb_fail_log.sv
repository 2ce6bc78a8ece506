// Sixteen-record fail log with a word read port for the register block.
module cmb_fail_log
  import cmb_pkg::*;
#(
    localparam int unsigned REC_IDX_W  = $clog2(LOG_RECORDS),
    localparam int unsigned WORD_IDX_W = $clog2(LOG_WORDS),
    localparam int unsigned COUNT_W    = $clog2(LOG_RECORDS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // record requested: instance, tag and background of its slot
    input logic                 i_clear,
    input logic                 i_request,
    input logic [REC_IDX_W-1:0] i_request_idx,
    input logic [   INST_W-1:0] i_inst,
    input tag_t                 i_tag,
    input bg_t                  i_bg,

    // record data back from the wrapper, in request order
    input  logic                      i_write,
    input  fail_entry_t               i_entry,
    output logic        [COUNT_W-1:0] o_count,

    // register read, combinational
    input  logic [ REC_IDX_W-1:0] i_rd_record,
    input  logic [WORD_IDX_W-1:0] i_rd_word,
    output logic [REG_DATA_W-1:0] o_rd_data
);

  // STORAGE
  // Record data has no reset, a record reads only while its valid bit is set.
  // The slot fields are written when the record is requested and the wrapper
  // fields when they arrive, both at the same index because records return in
  // request order.
  fail_rec_t                   record_r  [LOG_RECORDS];
  logic      [LOG_RECORDS-1:0] valid_r;
  logic      [    COUNT_W-1:0] count_r;
  logic      [  REC_IDX_W-1:0] write_idx;

  assign write_idx = count_r[REC_IDX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (i_request) begin
      record_r[i_request_idx].inst <= i_inst;
      record_r[i_request_idx].tag  <= i_tag;
      record_r[i_request_idx].bg   <= i_bg;
    end
    if (i_write) begin
      record_r[write_idx].addr <= i_entry.addr;
      record_r[write_idx].bits <= i_entry.bits;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      count_r <= '0;
    end else if (i_clear) begin
      valid_r <= '0;
      count_r <= '0;
    end else if (i_write) begin
      valid_r[write_idx] <= 1'b1;
      count_r            <= count_r + 1'b1;
    end
  end

  assign o_count = count_r;

  // WORD SELECT
  fail_rec_t                  rd_rec;
  logic                       rd_valid;
  logic      [REG_DATA_W-1:0] rd_word;

  assign rd_rec   = record_r[i_rd_record];
  assign rd_valid = valid_r[i_rd_record];

  always_comb begin
    rd_word = '0;
    unique case (i_rd_word)
      3'd0: begin
        rd_word[3:0]   = rd_rec.addr.col;
        rd_word[19:4]  = rd_rec.addr.row;
        rd_word[21:20] = rd_rec.addr.bank;
        rd_word[28:24] = rd_rec.inst;
        rd_word[31]    = 1'b1;
      end
      3'd1: begin
        rd_word[16:0]  = rd_rec.tag;
        rd_word[24:17] = rd_rec.bg.walk;
        rd_word[27:25] = rd_rec.bg.pattern;
      end
      3'd2: rd_word = rd_rec.bg.lfsr;
      3'd3: rd_word = rd_rec.bits[31:0];
      3'd4: rd_word = rd_rec.bits[63:32];
      3'd5: rd_word = rd_rec.bits[95:64];
      3'd6: rd_word = rd_rec.bits[127:96];
      3'd7: rd_word[15:0] = rd_rec.bits[143:128];
      default: ;
    endcase
  end

  assign o_rd_data = rd_valid ? rd_word : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= LOG_RECORDS)
  else $error("cmb_fail_log: log count above %0d", LOG_RECORDS);

  a_no_write_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> (32'(count_r) < LOG_RECORDS))
  else $error("cmb_fail_log: record written past the end of the log");

  a_no_write_on_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((i_write || i_request) && i_clear))
  else $error("cmb_fail_log: record written while the log clears");

  a_request_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_request |-> (32'(i_request_idx) >= 32'(count_r)) && !valid_r[i_request_idx])
  else $error("cmb_fail_log: request overwrites a record already written");

  a_valid_follows_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r == LOG_RECORDS'((LOG_RECORDS'(1) << count_r) - 1'b1))
  else $error("cmb_fail_log: valid records do not match the count");
`endif

endmodule
