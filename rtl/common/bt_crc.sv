`default_nettype none
module bt_crc #(
    parameter int unsigned CRC_W = 24,
    parameter logic [CRC_W-1:0] POLY = 24'h864CFB,
    parameter int unsigned DATA_W = 32
) (
    input  logic [ CRC_W-1:0] i_crc,
    input  logic [DATA_W-1:0] i_data,
    output logic [ CRC_W-1:0] o_crc
);

  typedef logic [CRC_W+DATA_W-1:0] row_t;
  typedef row_t [CRC_W-1:0] matrix_t;

  // each remainder bit is the parity of a fixed subset of {i_crc, i_data}, found at elaboration
  // by running the serial register on unit vectors, so synthesis sees one balanced xor tree per
  // bit rather than a chain of DATA_W conditional shifts
  function automatic matrix_t masks();
    matrix_t state;
    for (int j = 0; j < CRC_W; j++) begin
      state[j] = '0;
      state[j][DATA_W+j] = 1'b1;
    end
    for (int i = DATA_W - 1; i >= 0; i--) begin
      row_t feedback;
      feedback = state[CRC_W-1];
      feedback[i] = feedback[i] ^ 1'b1;
      for (int j = CRC_W - 1; j > 0; j--) begin
        state[j] = state[j-1] ^ (POLY[j] ? feedback : '0);
      end
      state[0] = POLY[0] ? feedback : '0;
    end
    return state;
  endfunction

  localparam matrix_t MASK = masks();

  for (genvar j = 0; j < CRC_W; j++) begin : g_bit
    assign o_crc[j] = ^({i_crc, i_data} & MASK[j]);
  end

  // a generator polynomial always has its x^0 term
  if (!POLY[0]) begin : g_bad_poly
    $error("bt_crc POLY %h lacks the x^0 term", POLY);
  end

endmodule
`default_nettype wire
