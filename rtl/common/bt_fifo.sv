`default_nettype none
module bt_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] storage_r[DEPTH];
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] write_ptr_nxt;
  logic [PTR_W-1:0] read_ptr_r;
  logic [PTR_W-1:0] read_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic push;
  logic pop;

  // handshakes
  assign o_ready = (count_r != FULL_COUNT);
  assign o_valid = (count_r != '0);
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign o_count = count_r;

  // and-or read mux, so a depth that is not a power of two never indexes past the array
  always_comb begin
    o_data = '0;
    for (int i = 0; i < DEPTH; i++) begin
      o_data |= storage_r[i] & {WIDTH{read_ptr_r == PTR_W'(i)}};
    end
  end

  // pointers and count
  always_comb begin
    write_ptr_nxt = write_ptr_r;
    read_ptr_nxt = read_ptr_r;
    count_nxt = count_r;
    if (push) begin
      write_ptr_nxt = (write_ptr_r == LAST_SLOT) ? '0 : write_ptr_r + 1'b1;
    end
    if (pop) begin
      read_ptr_nxt = (read_ptr_r == LAST_SLOT) ? '0 : read_ptr_r + 1'b1;
    end
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r <= read_ptr_nxt;
      count_r <= count_nxt;
    end
  end

  // storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      storage_r[write_ptr_r] <= i_data;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  if (2 ** COUNT_W > DEPTH + 1) begin : g_count_check
    assert property (count_r <= FULL_COUNT)
    else $error("fifo count past depth");
  end

  assert property (push |-> count_r < FULL_COUNT)
  else $error("fifo push while full");

  assert property (pop |-> count_r != '0)
  else $error("fifo pop while empty");

  assert property (count_r == '0 || count_r == FULL_COUNT |-> write_ptr_r == read_ptr_r)
  else $error("fifo pointers disagree with count");

  assert property (o_valid && !i_ready |=> o_valid && $stable(o_data))
  else $error("fifo output changed while stalled");
`endif

endmodule
`default_nettype wire
