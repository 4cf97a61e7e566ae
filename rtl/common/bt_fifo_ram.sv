`default_nettype none
module bt_fifo_ram #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 16,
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

  // three prefetch entries cover the read latency at one word per cycle without a path from
  // i_ready to the ram read port
  localparam int unsigned PREFETCH = 3;
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH + 1);
  localparam int unsigned CLAIMED_W = $clog2(PREFETCH + 2);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam logic [CLAIMED_W-1:0] PREFETCH_LIMIT = CLAIMED_W'(PREFETCH);

  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] stored_r;
  logic [COUNT_W-1:0] stored_nxt;
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] write_ptr_nxt;
  logic [PTR_W-1:0] read_ptr_r;
  logic [PTR_W-1:0] read_ptr_nxt;
  logic read_pending_r;
  logic push;
  logic pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic [WIDTH-1:0] ram_rdata;
  logic prefetch_push;
  logic prefetch_ready;
  logic [WIDTH-1:0] prefetch_data;
  logic [PREFETCH_COUNT_W-1:0] prefetch_count;
  logic [CLAIMED_W-1:0] prefetch_claimed;
  logic prefetch_room;

  // handshakes
  assign o_ready = (count_r != FULL_COUNT);
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign o_count = count_r;

  // a word skips the ram when nothing older is stored or on its way out of it
  assign prefetch_claimed = CLAIMED_W'(prefetch_count) + CLAIMED_W'(read_pending_r);
  assign prefetch_room = (prefetch_claimed < PREFETCH_LIMIT);
  assign bypass = push && (stored_r == '0) && !read_pending_r && prefetch_room;
  assign ram_write = push && !bypass;
  assign ram_read = (stored_r != '0) && prefetch_room;

  // ram pointers and counts
  always_comb begin
    write_ptr_nxt = write_ptr_r;
    read_ptr_nxt = read_ptr_r;
    stored_nxt = stored_r;
    count_nxt = count_r;
    if (ram_write) begin
      write_ptr_nxt = (write_ptr_r == LAST_SLOT) ? '0 : write_ptr_r + 1'b1;
    end
    if (ram_read) begin
      read_ptr_nxt = (read_ptr_r == LAST_SLOT) ? '0 : read_ptr_r + 1'b1;
    end
    if (ram_write && !ram_read) begin
      stored_nxt = stored_r + 1'b1;
    end else if (ram_read && !ram_write) begin
      stored_nxt = stored_r - 1'b1;
    end
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      stored_r <= '0;
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      read_pending_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      stored_r <= stored_nxt;
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r <= read_ptr_nxt;
      read_pending_r <= ram_read;
    end
  end

  bt_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_write),
      .i_waddr(write_ptr_r),
      .i_wdata(i_data),
      .i_re   (ram_read),
      .i_raddr(read_ptr_r),
      .o_rdata(ram_rdata)
  );

  // prefetch queue
  assign prefetch_push = bypass || read_pending_r;
  assign prefetch_data = read_pending_r ? ram_rdata : i_data;

  bt_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(prefetch_push),
      .o_ready(prefetch_ready),
      .i_data (prefetch_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(prefetch_count)
  );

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

  assert property (int'(count_r) == int'(stored_r) + int'(read_pending_r) + int'(prefetch_count))
  else $error("fifo count disagrees with ram and prefetch contents");

  assert property (ram_read |-> stored_r != '0)
  else $error("fifo read of an empty ram");

  assert property (ram_write |-> stored_r < FULL_COUNT)
  else $error("fifo write to a full ram");

  assert property (prefetch_push |-> prefetch_ready)
  else $error("fifo prefetch queue overflow");

  assert property (!(bypass && read_pending_r))
  else $error("fifo bypass collides with ram read data");

  assert property (o_valid && !i_ready |=> o_valid && $stable(o_data))
  else $error("fifo output changed while stalled");
`endif

endmodule
`default_nettype wire
