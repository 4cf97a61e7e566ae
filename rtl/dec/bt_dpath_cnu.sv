`default_nettype none
module bt_dpath_cnu
  import bt_pkg::*;
  import bt_dec_pkg::*;
#(
    localparam int unsigned ROW_ENTRY_W  = 2 * MAG_W + POS_W,
    localparam int unsigned POOL_ENTRY_W = APP_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // old message, stage rb
    input logic [ROW_ENTRY_W-1:0] i_row,
    input logic                   i_row_sign,
    input logic [      POS_W-1:0] i_row_position,
    input logic                   i_row_fresh,

    // subtract, stage rd
    input  logic                           i_sub_valid,
    input  logic                           i_sub_first,
    input  logic signed [       APP_W-1:0] i_sub_app,
    output logic        [POOL_ENTRY_W-1:0] o_pool_entry,
    output logic                           o_parity,

    // min search, stage re
    input logic             i_min_valid,
    input logic             i_min_first,
    input logic [POS_W-1:0] i_min_position,

    // normalization, stage rf
    input  logic                     i_norm_valid,
    input  logic   [      CTX_W-1:0] i_norm_context,
    input  alpha_t                   i_norm_alpha,
    output logic   [ROW_ENTRY_W-1:0] o_norm_row,

    // selection and add, stage wb
    input  logic                           i_sel_valid,
    input  logic        [       CTX_W-1:0] i_sel_context,
    input  logic        [       POS_W-1:0] i_sel_position,
    input  logic        [POOL_ENTRY_W-1:0] i_sel_pool_entry,
    output logic signed [       APP_W-1:0] o_sel_app,
    output logic                           o_sel_sign,
    output logic                           o_sel_changed
);

  localparam logic [MAG_W-1:0] MAG_LIMIT = '1;
  localparam logic [MIN_W-1:0] MIN_LIMIT = '1;
  localparam logic signed [APP_W+1:0] APP_LIMIT = (APP_W + 2)'(LLR_MAX);

  typedef struct packed {
    logic [MAG_W-1:0] n1;
    logic [MAG_W-1:0] n2;
    logic [POS_W-1:0] index;
    logic             sign;
  } context_t;

  function automatic logic signed [APP_W-1:0] saturate(input logic signed [APP_W+1:0] value);
    if (value > APP_LIMIT) begin
      return APP_W'(APP_LIMIT);
    end
    if (value < -APP_LIMIT) begin
      return APP_W'(-APP_LIMIT);
    end
    return value[APP_W-1:0];
  endfunction

  function automatic logic [MAG_W-1:0] normalize(input alpha_t alpha,
                                                 input logic [MIN_W-1:0] value);
    logic [ALPHA_W+MIN_W-1:0] scaled;
    scaled = ((ALPHA_W + MIN_W)'(alpha) * (ALPHA_W + MIN_W)'(value)) >> 4;
    return (scaled > (ALPHA_W + MIN_W)'(MAG_LIMIT)) ? MAG_LIMIT : scaled[MAG_W-1:0];
  endfunction

  // old message, two stages ahead of the subtract
  logic [MAG_W-1:0] row_n1;
  logic [MAG_W-1:0] row_n2;
  logic [POS_W-1:0] row_index;
  logic [MAG_W-1:0] row_magnitude;
  logic signed [MSG_W-1:0] message_rc_r;
  logic signed [MSG_W-1:0] message_rd_r;

  assign {row_n1, row_n2, row_index} = i_row;
  assign row_magnitude = (i_row_position == row_index) ? row_n2 : row_n1;

  always_ff @(posedge i_clk) begin
    if (i_row_fresh) begin
      message_rc_r <= '0;
    end else if (i_row_sign) begin
      message_rc_r <= -$signed({1'b0, row_magnitude});
    end else begin
      message_rc_r <= $signed({1'b0, row_magnitude});
    end
    message_rd_r <= message_rc_r;
  end

  // subtract and syndrome parity
  logic signed [APP_W-1:0] q_r;
  logic app_sign_r;
  logic parity_r;
  logic app_negative;

  assign app_negative = i_sub_app[APP_W-1];

  always_ff @(posedge i_clk) begin
    q_r <= saturate((APP_W + 2)'(i_sub_app) - (APP_W + 2)'(message_rd_r));
    app_sign_r <= app_negative;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_r <= 1'b0;
    end else if (i_sub_valid) begin
      parity_r <= i_sub_first ? app_negative : (parity_r ^ app_negative);
    end
  end

  assign o_pool_entry = {app_sign_r, q_r};
  assign o_parity = parity_r;

  // min search
  logic [MIN_W-1:0] magnitude;
  logic q_negative;
  logic [MIN_W-1:0] min1_r;
  logic [MIN_W-1:0] min2_r;
  logic [POS_W-1:0] index_r;
  logic sign_r;

  assign q_negative = q_r[APP_W-1];
  assign magnitude  = q_negative ? MIN_W'(-q_r) : MIN_W'(q_r);

  always_ff @(posedge i_clk) begin
    if (i_min_valid) begin
      if (i_min_first) begin
        min1_r  <= magnitude;
        min2_r  <= MIN_LIMIT;
        index_r <= i_min_position;
        sign_r  <= q_negative;
      end else begin
        sign_r <= sign_r ^ q_negative;
        if (magnitude < min1_r) begin
          min1_r  <= magnitude;
          min2_r  <= min1_r;
          index_r <= i_min_position;
        end else if (magnitude < min2_r) begin
          min2_r <= magnitude;
        end
      end
    end
  end

  // Contexts are data and are not reset, because a write-back only selects the context of a
  // layer that has closed. The assertion context_normalized of bt_dpath checks this.
  context_t context_r  [CONTEXTS];
  context_t normalized;

  assign normalized.n1 = normalize(i_norm_alpha, min1_r);
  assign normalized.n2 = normalize(i_norm_alpha, min2_r);
  assign normalized.index = index_r;
  assign normalized.sign = sign_r;
  assign o_norm_row = {normalized.n1, normalized.n2, normalized.index};

  always_ff @(posedge i_clk) begin
    if (i_norm_valid) begin
      context_r[i_norm_context] <= normalized;
    end
  end

  // selection and add
  context_t selected;
  logic signed [APP_W-1:0] pool_q;
  logic pool_app_sign;
  logic [MAG_W-1:0] new_magnitude;
  logic new_negative;
  logic signed [MSG_W-1:0] new_message;
  logic signed [APP_W-1:0] new_app;

  always_comb begin
    selected = '0;
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      if (i_sel_context == CTX_W'(c)) begin
        selected = context_r[c];
      end
    end
  end
  assign {pool_app_sign, pool_q} = i_sel_pool_entry;
  assign new_magnitude = (i_sel_position == selected.index) ? selected.n2 : selected.n1;
  assign new_negative = selected.sign ^ pool_q[APP_W-1];
  assign new_message = new_negative ? -$signed(
      {1'b0, new_magnitude}
  ) : $signed(
      {1'b0, new_magnitude}
  );
  assign new_app = saturate((APP_W + 2)'(pool_q) + (APP_W + 2)'(new_message));

  always_ff @(posedge i_clk) begin
    if (i_sel_valid) begin
      o_sel_app <= new_app;
      o_sel_sign <= new_negative;
      o_sel_changed <= new_app[APP_W-1] != pool_app_sign;
    end
  end

endmodule
`default_nettype wire
