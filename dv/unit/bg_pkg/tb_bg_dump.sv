`default_nettype none
module tb_bg_dump;
  import bt_bg_pkg::*;

  initial begin
    $display("counts %0d %0d %0d %0d %0d", BG1_CIRCULANTS, BG2_CIRCULANTS, BG_MAX_DEGREE,
             BG1_MAX_DEGREE, BG2_MAX_DEGREE);
    $display("shape 1 %0d %0d", BG1_ROWS, BG1_COLUMNS);
    $display("shape 2 %0d %0d", BG2_ROWS, BG2_COLUMNS);

    for (int k = 0; k < BG1_CIRCULANTS; k++) begin
      $write("circulant 1 %0d %0d", k, BG1_CIRCULANT[k].column);
      for (int set = 0; set < BG_SETS; set++) begin
        $write(" %0d", BG1_CIRCULANT[k].shift[set]);
      end
      $write("\n");
    end
    for (int row = 0; row < BG1_ROWS; row++) begin
      $display("row 1 %0d %0d %0d", row, BG1_ROW_START[row], BG1_ROW_DEGREE[row]);
    end

    for (int k = 0; k < BG2_CIRCULANTS; k++) begin
      $write("circulant 2 %0d %0d", k, BG2_CIRCULANT[k].column);
      for (int set = 0; set < BG_SETS; set++) begin
        $write(" %0d", BG2_CIRCULANT[k].shift[set]);
      end
      $write("\n");
    end
    for (int row = 0; row < BG2_ROWS; row++) begin
      $display("row 2 %0d %0d %0d", row, BG2_ROW_START[row], BG2_ROW_DEGREE[row]);
    end

    $display("end");
    $finish;
  end

endmodule
`default_nettype wire
