`default_nettype none
module bt_disp_close_fv #(
    parameter int unsigned BOUND = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // the open pack, whether its own core is free, and the close register
    input logic i_open,
    input logic i_core_free,
    input logic i_close_valid,
    input logic i_close_sent
);

  localparam int unsigned COUNT_W = $clog2(BOUND + 2);

  // cycles in a row with an open pack on a free core
  logic [COUNT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else if (i_open && i_core_free) begin
      wait_r <= (wait_r == COUNT_W'(BOUND + 1)) ? wait_r : wait_r + 1'b1;
    end else begin
      wait_r <= '0;
    end
  end

`ifdef FORMAL

  always_comb begin
    if (i_rst_n) begin
      f_close_bound : assert (wait_r <= COUNT_W'(BOUND));
      f_close_sent : assert (!i_close_valid || i_close_sent);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      c_free_core : cover (wait_r == COUNT_W'(BOUND) && i_close_sent);
    end
  end

`elsif BT_SVA

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_close_bound :
  assert property (i_open && i_core_free |-> ##[0:BOUND] !i_open);
  a_close_sent :
  assert property (i_close_valid |-> i_close_sent);
  c_free_core :
  cover property (i_open && i_core_free ##1 !i_open ##0 i_close_sent);

`endif

endmodule
`default_nettype wire
