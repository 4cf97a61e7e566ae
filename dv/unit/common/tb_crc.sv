`default_nettype none
module tb_crc #(
    localparam int unsigned WIDTHS   = 5,
    localparam int unsigned DATA_MAX = 256
) (
    input  logic [        23:0]       i_crc24a,
    input  logic [        23:0]       i_crc24b,
    input  logic [        15:0]       i_crc16,
    input  logic [DATA_MAX-1:0]       i_data,
    output logic [  WIDTHS-1:0][23:0] o_crc24a,
    output logic [  WIDTHS-1:0][23:0] o_crc24b,
    output logic [  WIDTHS-1:0][15:0] o_crc16
);

  // instance k takes the low DATA_W[k] bits of i_data
  localparam int unsigned DATA_W[WIDTHS] = '{1, 8, 13, 32, 256};

  for (genvar k = 0; k < WIDTHS; k++) begin : g_width
    bt_crc #(
        .CRC_W (24),
        .POLY  (24'h864CFB),
        .DATA_W(DATA_W[k])
    ) u_crc24a (
        .i_crc (i_crc24a),
        .i_data(i_data[DATA_W[k]-1:0]),
        .o_crc (o_crc24a[k])
    );

    bt_crc #(
        .CRC_W (24),
        .POLY  (24'h800063),
        .DATA_W(DATA_W[k])
    ) u_crc24b (
        .i_crc (i_crc24b),
        .i_data(i_data[DATA_W[k]-1:0]),
        .o_crc (o_crc24b[k])
    );

    bt_crc #(
        .CRC_W (16),
        .POLY  (16'h1021),
        .DATA_W(DATA_W[k])
    ) u_crc16 (
        .i_crc (i_crc16),
        .i_data(i_data[DATA_W[k]-1:0]),
        .o_crc (o_crc16[k])
    );
  end

endmodule
`default_nettype wire
