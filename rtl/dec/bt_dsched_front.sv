`default_nettype none
module bt_dsched_front
  import bt_pkg::PACK_SLOTS;
  import bt_pkg::pack_log_t;
  import bt_dec_pkg::*;
  import bt_dsched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // pack constants; i_restart flushes and starts again at circulant 0
    input logic        i_restart,
    input logic        i_enable,
    input logic        i_bg2,
    input pack_log_t   i_slots_log,
    input slot_shift_t i_zc,
    input logic        i_half,

    // progress of the shift table fill
    input logic            i_fill_busy,
    input logic            i_fill_half,
    input logic [CIRC_W:0] i_fill_count,

    // shift table read port
    output logic                           o_table_re,
    output logic        [SHIFT_ADDR_W-1:0] o_table_raddr,
    input  table_word_t                    i_table_rdata,

    // candidates in read order
    output logic       o_valid,
    input  logic       i_ready,
    output candidate_t o_candidate
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [CIRC_W-1:0] fetch_r;
  logic [CIRC_W-1:0] last_circulant;
  logic filled;
  logic fetch;
  logic lookup_valid_r;
  logic [CIRC_W-1:0] lookup_circulant_r;
  order_read_t lookup_entry_r;
  logic [COUNT_W-1:0] count_r;
  logic push;
  logic pop;

  assign last_circulant = i_bg2 ? CIRC_W'(bt_order_pkg::BG2_CIRCULANTS - 1) :
      CIRC_W'(bt_order_pkg::BG1_CIRCULANTS - 1);

  // The first pass of a pack may start while its shift table is still being filled. A word
  // is fetched only once the fill has written it in an earlier cycle, so that the table read
  // never meets the write of its own word.
  assign filled = !i_fill_busy || (i_fill_half != i_half) ||
      ((CIRC_W + 1)'(fetch_r) < i_fill_count);

  // the credit counts the lookup in flight, so a full queue never overflows
  assign fetch = i_enable && !i_restart && filled &&
      (count_r + COUNT_W'(lookup_valid_r) < COUNT_W'(DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r <= '0;
      lookup_valid_r <= 1'b0;
    end else if (i_restart) begin
      fetch_r <= '0;
      lookup_valid_r <= 1'b0;
    end else begin
      lookup_valid_r <= fetch;
      if (fetch) begin
        fetch_r <= (fetch_r == last_circulant) ? '0 : fetch_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch) begin
      lookup_entry_r <= order_read(i_bg2, fetch_r);
      lookup_circulant_r <= fetch_r;
    end
  end

  assign o_table_re = fetch;
  assign o_table_raddr = i_half ? SHIFT_ADDR_W'(MAX_CIRCULANTS + fetch_r) : SHIFT_ADDR_W'(fetch_r);

  // candidate from the looked-up entry and the shift values of its slots
  candidate_t  fetched;
  slot_shift_t down;

  assign down = unpack_shifts(i_table_rdata, i_slots_log);

  always_comb begin
    fetched.circulant = lookup_circulant_r;
    fetched.layer = lookup_entry_r.layer;
    fetched.column = lookup_entry_r.column;
    fetched.position = lookup_entry_r.position;
    fetched.first = lookup_entry_r.first;
    fetched.last = lookup_entry_r.last;
    fetched.pass_last = lookup_circulant_r == last_circulant;
    fetched.down = down;
    for (int unsigned slot = 0; slot < PACK_SLOTS; slot++) begin
      fetched.up[slot] = i_zc[slot] - down[slot];
    end
  end

  // candidate queue
  candidate_t queue_r[DEPTH];
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;

  assign push = lookup_valid_r && !i_restart;
  assign o_valid = (count_r != '0) && !i_restart;
  assign pop = o_valid && i_ready;
  assign o_candidate = queue_r[read_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      count_r <= '0;
      write_ptr_r <= '0;
      read_ptr_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
      if (push) begin
        write_ptr_r <= write_ptr_r + 1'b1;
      end
      if (pop) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        queue_r[entry] <= '0;
      end
    end else if (push) begin
      queue_r[write_ptr_r] <= fetched;
    end
  end

`ifndef SYNTHESIS
  queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (count_r < COUNT_W'(DEPTH) || pop))
  else $error("candidate queue overflow");

  candidate_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
      o_valid && !i_ready |=> $stable(
      o_candidate
  ))
  else $error("candidate changed while waiting");

  for (genvar slot = 0; slot < PACK_SLOTS; slot++) begin : g_check
    shift_below_lifting_size :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        push && i_zc[slot] != '0 |-> fetched.down[slot] < i_zc[slot])
    else $error("slot %0d shift value %0d not below the lifting size", slot, fetched.down[slot]);

    unused_slot_unshifted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        push && i_zc[slot] == '0 |-> fetched.down[slot] == '0)
    else $error("unused slot %0d has a shift", slot);
  end
`endif

endmodule
`default_nettype wire
