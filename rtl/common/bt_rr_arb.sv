`default_nettype none
module bt_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [      N-1:0] i_req,
    input  logic               i_accept,
    output logic [      N-1:0] o_grant,
    output logic [INDEX_W-1:0] o_grant_index
);

  // requesters at or above the pointer, as a mask
  logic [N-1:0] upper_r;
  logic [N-1:0] upper_nxt;
  logic [N-1:0] upper_req;
  logic [N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;

  assign upper_req = i_req & upper_r;

  // lowest upper requester first, then the lowest requester at all
  always_comb begin
    grant = '0;
    grant_index = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (i_req[i]) begin
        grant = '0;
        grant[i] = 1'b1;
        grant_index = INDEX_W'(i);
      end
    end
    for (int i = N - 1; i >= 0; i--) begin
      if (upper_req[i]) begin
        grant = '0;
        grant[i] = 1'b1;
        grant_index = INDEX_W'(i);
      end
    end
  end

  assign o_grant = grant;
  assign o_grant_index = grant_index;

  // pointer moves past the accepted requester
  always_comb begin
    upper_nxt = upper_r;
    if (i_accept && (i_req != '0)) begin
      for (int i = 0; i < N; i++) begin
        upper_nxt[i] = (INDEX_W'(i) > grant_index);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upper_r <= '1;
    end else begin
      upper_r <= upper_nxt;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property ($onehot0(o_grant))
  else $error("arbiter grant is not one-hot");

  assert property ((o_grant & ~i_req) == '0)
  else $error("arbiter grant without request");

  assert property (i_req != '0 |-> o_grant != '0)
  else $error("arbiter idle while requested");

  assert property (o_grant != '0 |-> o_grant[o_grant_index])
  else $error("arbiter index disagrees with grant");
`endif

endmodule
`default_nettype wire
