`default_nettype none
module bt_rrec_bank
  import bt_pkg::*;
  import bt_rrec_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_clear,
    input  logic       i_clear_buf,
    input  logic       i_req_valid,
    input  logic       i_req_buf,
    input  stage_row_t i_req_row,
    input  lane_mask_t i_req_mask,
    input  llr_beat_t  i_req_data,
    input  logic       i_req_end,
    output logic       o_done,
    output logic       o_done_buf,
    input  logic       i_rd_valid,
    input  logic       i_rd_buf,
    input  stage_row_t i_rd_row,
    output word_t      o_rd_data
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned WORD_W = WORD_POS * ACC_W;

  // written flags stand in for clearing the staging words
  logic [STAGE_ROWS-1:0] written_r[BUFFERS];

  logic [BUFFERS-1:0] ram_re;
  stage_row_t [BUFFERS-1:0] ram_raddr;
  logic [BUFFERS-1:0] ram_we;
  logic [WORD_W-1:0] ram_rdata[BUFFERS];

  // read stage
  logic s2_valid_r;
  logic s2_buf_r;
  stage_row_t s2_row_r;
  lane_mask_t s2_mask_r;
  llr_beat_t s2_data_r;
  logic s2_written_r;
  logic s2_end_r;

  // add stage
  logic s3_valid_r;
  logic s3_buf_r;
  stage_row_t s3_row_r;
  lane_mask_t s3_mask_r;
  llr_beat_t s3_data_r;
  word_t s3_base_r;
  logic s3_end_r;
  word_t s3_sum;

  // write stage
  logic s4_valid_r;
  logic s4_buf_r;
  stage_row_t s4_row_r;
  word_t s4_sum_r;
  logic s4_end_r;

  // last write, still invisible to a read issued with it
  logic s5_valid_r;
  logic s5_buf_r;
  stage_row_t s5_row_r;
  word_t s5_sum_r;

  logic rd_buf_r;
  logic rd_written_r;
  word_t stored;
  word_t base;

  // staging buffers
  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_buffer
    assign ram_re[buffer] = (i_req_valid && i_req_buf == buffer[0])
                          || (i_rd_valid && i_rd_buf == buffer[0]);
    assign ram_raddr[buffer] = (i_req_valid && i_req_buf == buffer[0]) ? i_req_row : i_rd_row;
    assign ram_we[buffer] = s4_valid_r && s4_buf_r == buffer[0];

    bt_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(STAGE_ROWS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (ram_we[buffer]),
        .i_waddr(s4_row_r),
        .i_wdata(s4_sum_r),
        .i_re   (ram_re[buffer]),
        .i_raddr(ram_raddr[buffer]),
        .o_rdata(ram_rdata[buffer])
    );
  end

  always_ff @(posedge i_clk) begin
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      if (!i_rst_n || (i_clear && i_clear_buf == buffer[0])) begin
        written_r[buffer] <= '0;
      end else if (ram_we[buffer]) begin
        written_r[buffer][s4_row_r] <= 1'b1;
      end
    end
  end

  // newest copy of the word, from the add stage, the write stage, the last write or the ram
  assign stored = s2_written_r ? ram_rdata[s2_buf_r] : '0;

  always_comb begin
    if (s3_valid_r && s3_buf_r == s2_buf_r && s3_row_r == s2_row_r) begin
      base = s3_sum;
    end else if (s4_valid_r && s4_buf_r == s2_buf_r && s4_row_r == s2_row_r) begin
      base = s4_sum_r;
    end else if (s5_valid_r && s5_buf_r == s2_buf_r && s5_row_r == s2_row_r) begin
      base = s5_sum_r;
    end else begin
      base = stored;
    end
  end

  always_comb begin
    for (int x = 0; x < WORD_POS; x++) begin
      s3_sum[x] = s3_mask_r[x] ? s3_base_r[x] + ACC_W'(s3_data_r[x]) : s3_base_r[x];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_end_r   <= 1'b0;
      s3_valid_r <= 1'b0;
      s3_end_r   <= 1'b0;
      s4_valid_r <= 1'b0;
      s4_end_r   <= 1'b0;
      s5_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= i_req_valid;
      s2_end_r   <= i_req_end;
      s3_valid_r <= s2_valid_r;
      s3_end_r   <= s2_end_r;
      s4_valid_r <= s3_valid_r;
      s4_end_r   <= s3_end_r;
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_buf_r <= i_req_buf;
    s2_row_r <= i_req_row;
    s2_mask_r <= i_req_mask;
    s2_data_r <= i_req_data;
    s2_written_r <= written_r[i_req_buf][i_req_row];
    s3_buf_r <= s2_buf_r;
    s3_row_r <= s2_row_r;
    s3_mask_r <= s2_mask_r;
    s3_data_r <= s2_data_r;
    s3_base_r <= base;
    s4_buf_r <= s3_buf_r;
    s4_row_r <= s3_row_r;
    s4_sum_r <= s3_sum;
    s5_buf_r <= s4_buf_r;
    s5_row_r <= s4_row_r;
    s5_sum_r <= s4_sum_r;
  end

  // the block is complete in staging once its last segment is written
  assign o_done = s4_end_r;
  assign o_done_buf = s4_buf_r;

  // read-out port
  always_ff @(posedge i_clk) begin
    rd_buf_r <= i_rd_buf;
    rd_written_r <= written_r[i_rd_buf][i_rd_row];
  end

  assign o_rd_data = rd_written_r ? ram_rdata[rd_buf_r] : '0;

`ifndef SYNTHESIS
  logic overflow;

  always_comb begin
    overflow = 1'b0;
    for (int x = 0; x < WORD_POS; x++) begin
      if (s3_mask_r[x] && ((s3_base_r[x] > 0 && s3_data_r[x] > 0 && s3_sum[x] < 0)
          || (s3_base_r[x] < 0 && s3_data_r[x] < 0 && s3_sum[x] >= 0))) begin
        overflow = 1'b1;
      end
    end
  end

  sum_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> !overflow)
  else $error("staging sum overflow in row %0d", s3_row_r);

  one_reader_per_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && i_rd_valid |-> i_req_buf != i_rd_buf)
  else $error("fill and read-out on one staging buffer");

  no_write_while_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && s4_valid_r |-> s4_buf_r != i_rd_buf)
  else $error("fill writes a staging buffer under read-out");

  clear_idle_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |-> !(i_req_valid && i_req_buf == i_clear_buf)
      && !(s2_valid_r && s2_buf_r == i_clear_buf) && !(s3_valid_r && s3_buf_r == i_clear_buf)
      && !(s4_valid_r && s4_buf_r == i_clear_buf) && !(i_rd_valid && i_rd_buf == i_clear_buf))
  else $error("staging buffer cleared while in use");

  row_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid |-> 32'(i_req_row) < STAGE_ROWS)
  else $error("staging row %0d out of range", i_req_row);
`endif

endmodule
`default_nettype wire
