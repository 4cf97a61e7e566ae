module bt_crc #(
    parameter int unsigned CRC_W = 24,
    parameter logic [CRC_W-1:0] POLY = 24'h864CFB,
    parameter int unsigned DATA_W = 32
) (
    input  logic [ CRC_W-1:0] i_crc,
    input  logic [DATA_W-1:0] i_data,
    output logic [ CRC_W-1:0] o_crc
);

  // the loop unrolls into one xor tree per remainder bit
  always_comb begin
    logic [CRC_W-1:0] remainder;
    remainder = i_crc;
    for (int i = DATA_W - 1; i >= 0; i--) begin
      if (remainder[CRC_W-1] ^ i_data[i]) begin
        remainder = {remainder[CRC_W-2:0], 1'b0} ^ POLY;
      end else begin
        remainder = {remainder[CRC_W-2:0], 1'b0};
      end
    end
    o_crc = remainder;
  end

  // a generator polynomial always has its x^0 term
  if (!POLY[0]) begin : g_bad_poly
    $error("bt_crc POLY %h lacks the x^0 term", POLY);
  end

endmodule
