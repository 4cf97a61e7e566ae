`default_nettype none
module bt_divider #(
    parameter int unsigned DIVIDEND_W = 32,
    parameter int unsigned DIVISOR_W  = 16
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    output logic                  o_ready,
    input  logic [DIVIDEND_W-1:0] i_dividend,
    input  logic [ DIVISOR_W-1:0] i_divisor,
    output logic                  o_valid,
    input  logic                  i_ready,
    output logic [DIVIDEND_W-1:0] o_quotient,
    output logic [ DIVISOR_W-1:0] o_remainder
);

  localparam int unsigned STEP_W = $clog2(DIVIDEND_W + 1);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(DIVIDEND_W - 1);

  typedef enum logic [1:0] {
    IDLE,
    BUSY,
    DONE
  } state_e;

  state_e                  state_r;
  state_e                  state_nxt;
  logic   [    STEP_W-1:0] step_r;
  logic   [    STEP_W-1:0] step_nxt;
  logic   [DIVIDEND_W-1:0] quotient_r;
  logic   [DIVIDEND_W-1:0] quotient_nxt;
  logic   [ DIVISOR_W-1:0] remainder_r;
  logic   [ DIVISOR_W-1:0] remainder_nxt;
  logic   [ DIVISOR_W-1:0] divisor_r;
  logic   [ DIVISOR_W-1:0] divisor_nxt;
  logic   [   DIVISOR_W:0] partial;
  logic   [   DIVISOR_W:0] difference;
  logic                    fits;

  assign o_ready = (state_r == IDLE);
  assign o_valid = (state_r == DONE);
  assign o_quotient = quotient_r;
  assign o_remainder = remainder_r;

  // restoring step, with the dividend shifting out of the quotient register as quotient bits
  // shift in. the remainder stays below the divisor, so the top bit of the difference is the borrow
  assign partial = {remainder_r, quotient_r[DIVIDEND_W-1]};
  assign difference = partial - {1'b0, divisor_r};
  assign fits = !difference[DIVISOR_W];

  always_comb begin
    state_nxt = state_r;
    step_nxt = step_r;
    quotient_nxt = quotient_r;
    remainder_nxt = remainder_r;
    divisor_nxt = divisor_r;
    case (state_r)
      IDLE: begin
        if (i_valid) begin
          state_nxt = BUSY;
          step_nxt = '0;
          quotient_nxt = i_dividend;
          remainder_nxt = '0;
          divisor_nxt = i_divisor;
        end
      end
      BUSY: begin
        quotient_nxt = {quotient_r[DIVIDEND_W-2:0], fits};
        remainder_nxt = fits ? difference[DIVISOR_W-1:0] : partial[DIVISOR_W-1:0];
        step_nxt = step_r + 1'b1;
        if (step_r == LAST_STEP) begin
          state_nxt = DONE;
        end
      end
      DONE: begin
        if (i_ready) begin
          state_nxt = IDLE;
        end
      end
      default: state_nxt = IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
      step_r  <= '0;
    end else begin
      state_r <= state_nxt;
      step_r  <= step_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    quotient_r  <= quotient_nxt;
    remainder_r <= remainder_nxt;
    divisor_r   <= divisor_nxt;
  end

  if (DIVIDEND_W < 2 || DIVISOR_W < 1) begin : g_bad_width
    $error("bt_divider needs DIVIDEND_W of at least 2 and DIVISOR_W of at least 1");
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (i_valid && o_ready |-> i_divisor != '0)
  else $error("divide by zero");

  assert property (state_r == BUSY |-> remainder_r < divisor_r)
  else $error("divider remainder not below divisor");

  assert property (o_valid && !i_ready |=> o_valid && $stable({o_quotient, o_remainder}))
  else $error("divider result changed while stalled");
`endif

endmodule
`default_nettype wire
