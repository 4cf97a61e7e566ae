`default_nettype none
package bt_enc_ldpc_pkg;

  import bt_bg_pkg::*;

  // code structure
  localparam int unsigned CORE_ROWS = 4;
  localparam int unsigned CORE_ROW_W = $clog2(CORE_ROWS);
  localparam int unsigned BG1_INFO_COLS = 22;
  localparam int unsigned BG2_INFO_COLS = 10;
  localparam int unsigned BG1_CODE_COLS = BG1_COLUMNS - 2;
  localparam int unsigned BG2_CODE_COLS = BG2_COLUMNS - 2;
  localparam int unsigned CODE_COL_W = $clog2(BG1_CODE_COLS + 1);
  localparam int unsigned ROW_INDEX_W = $clog2(BG1_ROWS);

  // extension steps placed between the last core step and the parity solve
  localparam int unsigned SOLVE_GAP = 2;

  // columns waiting for the packer
  localparam int unsigned COLUMN_QUEUE = 4;
  localparam int unsigned CREDIT_W = $clog2(COLUMN_QUEUE + 1);

  // repacking window, one partial word and one column
  localparam int unsigned PLACE_W = bt_enc_pkg::CB_WORD_W + bt_pkg::LANES;
  localparam int unsigned OFFSET_W = $clog2(bt_enc_pkg::CB_WORD_W);

  typedef enum logic [1:0] {
    STEP_CORE     = 2'd0,
    STEP_PARITY_A = 2'd1,
    STEP_PARITY_0 = 2'd2,
    STEP_EXT      = 2'd3
  } step_kind_e;

  // one circulant, or one pass of the core parity solve
  typedef struct packed {
    logic [BG_SETS-1:0][BG_SHIFT_W-1:0] shift;
    logic [BG_SETS-1:0] negate;
    step_kind_e kind;
    logic [BG_COLUMN_W-1:0] column;
    logic [CORE_ROW_W-1:0] row;
    logic first;
    logic last;
    logic capture;
  } step_t;

  // the step fields that follow a step down the pipeline
  typedef struct packed {
    step_kind_e kind;
    logic [BG_COLUMN_W-1:0] column;
    logic [CORE_ROW_W-1:0] row;
    logic first;
    logic last;
    logic capture;
    logic final_step;
  } step_tag_t;

  // the fields that the accumulators use
  typedef struct packed {
    step_kind_e kind;
    logic [CORE_ROW_W-1:0] row;
    logic first;
    logic last;
  } result_tag_t;

  function automatic int unsigned info_cols(input bit bg2);
    return bg2 ? BG2_INFO_COLS : BG1_INFO_COLS;
  endfunction

  function automatic int unsigned graph_rows(input bit bg2);
    return bg2 ? BG2_ROWS : BG1_ROWS;
  endfunction

  function automatic bg_circulant_t circulant(input bit bg2, input logic [BG_INDEX_W-1:0] index);
    return bg2 ? BG2_CIRCULANT[$clog2(BG2_CIRCULANTS)'(index)] : BG1_CIRCULANT[index];
  endfunction

  function automatic logic [BG_INDEX_W-1:0] entry(input bit bg2, input logic [ROW_INDEX_W-1:0] row,
                                                  input logic [BG_DEGREE_W-1:0] k);
    return (bg2 ? BG2_ROW_START[row] : BG1_ROW_START[row]) + BG_INDEX_W'(k);
  endfunction

  function automatic logic [BG_DEGREE_W-1:0] degree(input bit bg2,
                                                    input logic [ROW_INDEX_W-1:0] row);
    return bg2 ? BG2_ROW_DEGREE[row] : BG1_ROW_DEGREE[row];
  endfunction

  // table entry of a row and column, or -1
  function automatic int find(input bit bg2, input logic [ROW_INDEX_W-1:0] row,
                              input logic [BG_COLUMN_W-1:0] column);
    for (int k = 0; k < int'(degree(bg2, row)); k++) begin
      if (circulant(bg2, entry(bg2, row, BG_DEGREE_W'(k))).column == column) begin
        return int'(entry(bg2, row, BG_DEGREE_W'(k)));
      end
    end
    return -1;
  endfunction

  function automatic int unsigned step_count(input bit bg2);
    int unsigned count;
    count = 2;
    for (int row = 0; row < int'(graph_rows(bg2)); row++) begin
      for (int k = 0; k < int'(degree(bg2, ROW_INDEX_W'(row))); k++) begin
        if (row < CORE_ROWS) begin
          if (int'(circulant(
                  bg2, entry(bg2, ROW_INDEX_W'(row), BG_DEGREE_W'(k))
              ).column) < int'(info_cols(
                  bg2
              ))) begin
            count++;
          end
        end else if (k + 1 < int'(degree(bg2, ROW_INDEX_W'(row)))) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  localparam int unsigned BG1_STEPS = step_count(1'b0);
  localparam int unsigned BG2_STEPS = step_count(1'b1);
  localparam int unsigned MAX_STEPS = BG1_STEPS;
  localparam int unsigned STEP_W = $clog2(MAX_STEPS);

  // The list is padded with empty steps to a power of two, so that no index of STEP_W bits
  // reads past its end.
  localparam int unsigned LIST_ENTRIES = 2 ** STEP_W;

  typedef step_t [LIST_ENTRIES-1:0] step_list_t;

  // The core rows run column by column, so that the first read of each info column can also
  // go to the circular buffer in order. The solve passes the sum of the core rows through the
  // shifter twice, for P^(a-b) and P^-b, where a and b are the shifts of the first parity
  // column in row 0 and in its other row besides 3 (row 1 of base graph 1, row 2 of base
  // graph 2). Only set 6 of base graph 1 has a b above 1.
  function automatic step_list_t step_list(input bit bg2);
    step_list_t list;
    int unsigned count;
    int unsigned extension;
    logic [CORE_ROWS-1:0] seen;
    logic [BG_SETS-1:0][BG_SHIFT_W-1:0] a_shift;
    logic [BG_SETS-1:0][BG_SHIFT_W-1:0] b_shift;

    for (int unsigned position = 0; position < LIST_ENTRIES; position++) begin
      list[position] = '0;
    end
    count = 0;
    seen  = '0;
    for (int unsigned column = 0; column < info_cols(bg2); column++) begin
      bit column_seen;
      column_seen = 0;
      for (int unsigned row = 0; row < CORE_ROWS; row++) begin
        int index;
        index = find(bg2, ROW_INDEX_W'(row), BG_COLUMN_W'(column));
        if (index >= 0) begin
          list[count].shift = circulant(bg2, BG_INDEX_W'(index)).shift;
          list[count].kind = STEP_CORE;
          list[count].column = BG_COLUMN_W'(column);
          list[count].row = CORE_ROW_W'(row);
          list[count].first = !seen[row];
          list[count].capture = column >= 2 && !column_seen;
          seen[row] = 1'b1;
          column_seen = 1;
          count++;
        end
      end
    end

    a_shift = circulant(bg2, BG_INDEX_W'(find(bg2, 0, BG_COLUMN_W'(info_cols(bg2))))).shift;
    b_shift =
        circulant(bg2, BG_INDEX_W'(find(bg2, bg2 ? 2 : 1, BG_COLUMN_W'(info_cols(bg2))))).shift;
    extension = 0;
    for (int row = CORE_ROWS; row < int'(graph_rows(bg2)); row++) begin
      for (int k = 0; k + 1 < int'(degree(bg2, ROW_INDEX_W'(row))); k++) begin
        bg_circulant_t current;
        current = circulant(bg2, entry(bg2, ROW_INDEX_W'(row), BG_DEGREE_W'(k)));
        if (extension == SOLVE_GAP) begin
          for (int unsigned set = 0; set < BG_SETS; set++) begin
            int difference;
            difference = int'(a_shift[set]) - int'(b_shift[set]);
            list[count].shift[set] = BG_SHIFT_W'(difference < 0 ? -difference : difference);
            list[count].negate[set] = difference < 0;
            list[count+1].shift[set] = b_shift[set];
            list[count+1].negate[set] = 1'b1;
          end
          list[count].kind   = STEP_PARITY_A;
          list[count+1].kind = STEP_PARITY_0;
          count += 2;
        end
        list[count].shift  = current.shift;
        list[count].kind   = STEP_EXT;
        list[count].column = current.column;
        list[count].first  = k == 0;
        list[count].last   = k + 2 == int'(degree(bg2, ROW_INDEX_W'(row)));
        extension++;
        count++;
      end
    end
    return list;
  endfunction

  localparam step_list_t BG1_STEP_LIST = step_list(1'b0);
  localparam step_list_t BG2_STEP_LIST = step_list(1'b1);

endpackage
`default_nettype wire
