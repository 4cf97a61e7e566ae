`default_nettype none
module bt_enc_seg_tbcrc
  import bt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job setup
    input logic       i_start,
    input logic [4:0] i_pad,
    input logic       i_crc16,

    // transport-block beats as taken, byte 0 in lane 0
    input logic                  i_valid,
    input logic [SYS_DATA_W-1:0] i_data,
    input logic                  i_last,

    output logic        o_done,
    output logic [23:0] o_crc
);

  localparam int unsigned BEAT_BYTES = SYS_DATA_W / 8;

  logic                  first_r;
  logic [SYS_DATA_W-1:0] previous_r;
  logic [SYS_DATA_W-1:0] aligned;

  logic                  s0_valid_r;
  logic                  s0_first_r;
  logic                  s0_last_r;
  logic [SYS_DATA_W-1:0] s0_data_r;
  logic [SYS_DATA_W-1:0] crc_data;

  logic [          23:0] crc_r;
  logic [          23:0] crc_start;
  logic [          23:0] crc24_next;
  logic [          15:0] crc16_next;
  logic                  done_r;

  // The block is shifted up by i_pad zero bytes so that its last beat is full. The remainder
  // starts at 0, so leading zeros leave it unchanged and no partial-beat tail step is needed.
  assign aligned = SYS_DATA_W'({i_data, first_r ? SYS_DATA_W'(0) : previous_r}
      >> {6'(BEAT_BYTES) - {1'b0, i_pad}, 3'b000});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r    <= 1'b1;
      s0_valid_r <= 1'b0;
      done_r     <= 1'b0;
    end else begin
      s0_valid_r <= i_valid && !i_start;
      if (i_start) begin
        first_r <= 1'b1;
        done_r  <= 1'b0;
      end else begin
        if (i_valid) begin
          first_r <= 1'b0;
        end
        if (s0_valid_r && s0_last_r) begin
          done_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      previous_r <= i_data;
      s0_data_r  <= aligned;
      s0_first_r <= first_r;
      s0_last_r  <= i_last;
    end
  end

  // byte 0 enters the remainder first, most significant bit first
  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      crc_data[8*(BEAT_BYTES-1-lane)+:8] = s0_data_r[8*lane+:8];
    end
  end

  assign crc_start = s0_first_r ? '0 : crc_r;

  bt_crc #(
      .CRC_W (24),
      .POLY  (24'h864CFB),
      .DATA_W(SYS_DATA_W)
  ) u_crc24a (
      .i_crc (crc_start),
      .i_data(crc_data),
      .o_crc (crc24_next)
  );

  bt_crc #(
      .CRC_W (16),
      .POLY  (16'h1021),
      .DATA_W(SYS_DATA_W)
  ) u_crc16 (
      .i_crc (crc_start[15:0]),
      .i_data(crc_data),
      .o_crc (crc16_next)
  );

  always_ff @(posedge i_clk) begin
    if (s0_valid_r) begin
      crc_r <= i_crc16 ? {8'h00, crc16_next} : crc24_next;
    end
  end

  assign o_done = done_r;
  assign o_crc  = crc_r;

`ifndef SYNTHESIS
  no_beat_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r && !i_start |-> !i_valid)
  else $error("transport-block beat after the job's last beat");
`endif

endmodule
`default_nettype wire
