`default_nettype none
module bt_reg_slice #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic             out_valid_nxt;
  logic [WIDTH-1:0] out_data_r;
  logic [WIDTH-1:0] out_data_nxt;
  logic             skid_valid_r;
  logic             skid_valid_nxt;
  logic [WIDTH-1:0] skid_data_r;
  logic [WIDTH-1:0] skid_data_nxt;
  logic             push;
  logic             pop;

  // ready depends only on the skid register, so i_ready never reaches o_ready
  assign o_ready = !skid_valid_r;
  assign o_valid = out_valid_r;
  assign o_data = out_data_r;
  assign push = i_valid && o_ready;
  assign pop = out_valid_r && i_ready;

  always_comb begin
    out_valid_nxt  = out_valid_r;
    out_data_nxt   = out_data_r;
    skid_valid_nxt = skid_valid_r;
    skid_data_nxt  = skid_data_r;

    // output register
    if (!out_valid_r || pop) begin
      if (skid_valid_r) begin
        out_valid_nxt = 1'b1;
        out_data_nxt  = skid_data_r;
      end else begin
        out_valid_nxt = push;
        out_data_nxt  = i_data;
      end
    end

    // skid register
    if (skid_valid_r) begin
      skid_valid_nxt = !pop;
    end else if (push && out_valid_r && !pop) begin
      skid_valid_nxt = 1'b1;
      skid_data_nxt  = i_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_data_r  <= out_data_nxt;
    skid_data_r <= skid_data_nxt;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (skid_valid_r |-> out_valid_r)
  else $error("reg slice skid holds data ahead of the output register");

  assert property (o_valid && !i_ready |=> o_valid && $stable(o_data))
  else $error("reg slice output changed while stalled");
`endif

endmodule
`default_nettype wire
