`default_nettype none
module bt_enc_rm_pack
  import bt_pkg::*;
  import bt_enc_pkg::*;
  import bt_enc_rm_pkg::*;
(
    input  logic     [   QM_W-1:0]                               i_qm,
    // verilator lint_off UNUSEDSIGNAL
    // the planner's pops and word counts serve the fetch
    input  rm_beat_t                                             i_beat,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [RM_ROWS-1:0][RM_WINDOW-1:0][CB_WORD_W-1:0] i_words,
    output logic     [RM_BITS-1:0]                               o_bits
);

  // bits a row can give in one beat: 64, 32, 16, 16, 10, 10, 8, 8
  function automatic int unsigned row_bits(input int unsigned row);
    if (row == 0) return RM_BITS;
    if (row == 1) return RM_BITS / 2;
    if (row < 4) return RM_BITS / 4;
    if (row < 6) return RM_BITS / 6;
    return RM_BITS / 8;
  endfunction

  logic [RM_ROWS-1:0][RM_BITS-1:0] run;
  logic [RM_BITS-1:0]              woven;
  logic [RM_BITS-1:0]              valid_mask;

  // each row's run from its window
  for (genvar row = 0; row < RM_ROWS; row++) begin : g_run
    localparam int unsigned WIDTH = row_bits(row);
    // verilator lint_off UNUSEDSIGNAL
    logic [RM_WINDOW*CB_WORD_W-1:0] shifted;
    // verilator lint_on UNUSEDSIGNAL

    assign shifted = {i_words[row][1], i_words[row][0]} >> i_beat.offset[row];
    always_comb begin
      run[row] = '0;
      run[row][WIDTH-1:0] = shifted[WIDTH-1:0];
    end
  end

  // row i of group j lands on bit j Qm + i
  always_comb begin
    woven = '0;
    case (i_qm)
      QM_W'(1): woven = run[0];
      QM_W'(2): begin
        for (int group = 0; group < RM_BITS / 2; group++) begin
          for (int row = 0; row < 2; row++) woven[group*2+row] = run[row][group];
        end
      end
      QM_W'(4): begin
        for (int group = 0; group < RM_BITS / 4; group++) begin
          for (int row = 0; row < 4; row++) woven[group*4+row] = run[row][group];
        end
      end
      QM_W'(6): begin
        for (int group = 0; group < RM_BITS / 6; group++) begin
          for (int row = 0; row < 6; row++) woven[group*6+row] = run[row][group];
        end
      end
      default: begin
        for (int group = 0; group < RM_BITS / 8; group++) begin
          for (int row = 0; row < 8; row++) woven[group*8+row] = run[row][group];
        end
      end
    endcase
  end

  // bits past the count are 0
  always_comb begin
    for (int bit_index = 0; bit_index < RM_BITS; bit_index++) begin
      valid_mask[bit_index] = RM_COUNT_W'(bit_index) < i_beat.count;
    end
  end

  assign o_bits = woven & valid_mask;

endmodule
`default_nettype wire
