`default_nettype none
module bt_wr_env_fv
  import bt_pkg::*;
  import bt_out_pkg::*;
#(
    // cycles from a write's last data beat to its response at most, 0 for responses left free
    parameter int unsigned B_BOUND = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // drain: a word waiting to issue, and whether the token leaving the pipeline is a beat
    input logic                 i_want,
    input logic                 i_beat,
    input logic    [ADDR_W-6:0] i_beat_line,
    input logic                 i_beat_status,
    input job_id_t              i_beat_job,
    input ring_t                i_beat_ring,
    input logic                 i_beat_job_last,

    // job headers and ring head writes
    input logic i_hdr_valid,
    input logic i_hwb_valid,

    // write responses
    input logic       i_sys_bvalid,
    input logic [1:0] i_sys_bresp
);

  localparam int unsigned PIPE = 4;
  localparam int unsigned OPEN_W = $clog2(WR_OUTSTANDING + 4);

  // reset in the first cycle only
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb assume (started_r ? i_rst_n : !i_rst_n);

  // the RAM wrapper has no reset, so its write register settles a cycle later
  logic settled_r = 1'b0;
  always_ff @(posedge i_clk) settled_r <= started_r;

  // drain issue against the room reported by the burst former, as in bt_out_drain
  logic [SPACE_W-1:0] space;
  logic [PIPE-1:0] pipe_r;
  logic [$clog2(PIPE+1)-1:0] in_flight;
  logic space_ok;
  logic issue;
  logic held;

  assign in_flight = $countones(pipe_r);
  assign space_ok = space > SPACE_W'(in_flight) + SPACE_W'(1);
  assign issue = i_want && space_ok;
  assign held = i_want && !space_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pipe_r <= '0;
    else pipe_r <= {pipe_r[PIPE-2:0], issue};
  end

  beat_t beat;
  always_comb begin
    beat = '0;
    beat.strb = '1;
    beat.addr = {i_beat_line, 5'd0};
    beat.status = i_beat_status;
    beat.job = i_beat_job;
    beat.ring = i_beat_ring;
    beat.job_last = i_beat_job_last;
  end

  // design under proof
  logic   burst_valid;
  logic   burst_ready;
  burst_t burst;
  logic   wbeat_valid;
  logic   wbeat_ready;
  wbeat_t wbeat;
  logic   sys_awvalid;
  logic   sys_wvalid;
  logic   sys_wlast;
  logic   sys_bready;

  bt_out_burst u_burst (
      .i_clk,
      .i_rst_n,
      .i_beat_valid(pipe_r[PIPE-1] && i_beat),
      .i_beat(beat),
      .o_space(space),
      .o_burst_valid(burst_valid),
      .i_burst_ready(burst_ready),
      .o_burst(burst),
      .o_wbeat_valid(wbeat_valid),
      .i_wbeat_ready(wbeat_ready),
      .o_wbeat(wbeat)
  );

  // the port takes every address and data beat at once
  bt_out_wr u_wr (
      .i_clk,
      .i_rst_n,
      .i_burst_valid(burst_valid),
      .o_burst_ready(burst_ready),
      .i_burst(burst),
      .i_wbeat_valid(wbeat_valid),
      .o_wbeat_ready(wbeat_ready),
      .i_wbeat(wbeat),
      .i_hdr_valid,
      .i_hdr_hold(1'b0),
      .o_hdr_ready(),
      .i_hdr_addr('0),
      .i_hdr_data('0),
      .i_hdr_job('0),
      .i_hdr_ring('0),
      .i_hwb_valid,
      .o_hwb_ready(),
      .i_hwb_addr('0),
      .i_hwb_data('0),
      .o_resp_valid(),
      .o_resp_tag(),
      .o_resp_err(),
      .o_sys_awid(),
      .o_sys_awaddr(),
      .o_sys_awlen(),
      .o_sys_awsize(),
      .o_sys_awburst(),
      .o_sys_awvalid(sys_awvalid),
      .i_sys_awready(1'b1),
      .o_sys_wdata(),
      .o_sys_wstrb(),
      .o_sys_wlast(sys_wlast),
      .o_sys_wvalid(sys_wvalid),
      .i_sys_wready(1'b1),
      .i_sys_bid(AWID_SYS),
      .i_sys_bresp,
      .i_sys_bvalid,
      .o_sys_bready(sys_bready)
  );

  // a response only for a write whose address and last beat have gone
  logic [OPEN_W-1:0] aw_open_r;
  logic [OPEN_W-1:0] w_open_r;
  logic w_done;
  logic b_done;
  assign w_done = sys_wvalid && sys_wlast;
  assign b_done = i_sys_bvalid && sys_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
      w_open_r  <= '0;
    end else begin
      aw_open_r <= aw_open_r + OPEN_W'(sys_awvalid) - OPEN_W'(b_done);
      w_open_r  <= w_open_r + OPEN_W'(w_done) - OPEN_W'(b_done);
    end
  end

  always_comb begin
    if (i_sys_bvalid) assume (sys_bready && aw_open_r != '0 && w_open_r != '0);
  end

  // responses in order, each within B_BOUND cycles of its last beat
  if (B_BOUND > 1) begin : g_bound
    logic [B_BOUND-2:0] recent_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) recent_r <= '0;
      else recent_r <= {recent_r, w_done};
    end
    always_comb begin
      if (32'(w_open_r) > $countones(recent_r)) assume (i_sys_bvalid);
    end
`ifdef FORMAL
    always_comb begin
      if (i_rst_n) l_overdue : assert (32'(w_open_r) <= $countones(recent_r) + 1);
    end
`endif
  end else if (B_BOUND == 1) begin : g_next
    always_comb begin
      if (w_open_r != '0) assume (i_sys_bvalid);
    end
`ifdef FORMAL
    always_comb begin
      if (i_rst_n) l_overdue : assert (w_open_r <= OPEN_W'(1));
    end
`endif
  end

  // the drain waits for room only in cycles in which the port takes a data beat, or, with
  // responses left free, in the second cycle after all write tags were in use
  logic tags_full;
  logic [1:0] tags_full_r;
  assign tags_full = !u_wr.tag_ready;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tags_full_r <= '0;
    else tags_full_r <= {tags_full_r[0], tags_full};
  end

  always_comb begin
    if (i_rst_n) begin
      if (B_BOUND == 0) begin
        l_rate_tags : assert (!held || sys_wvalid || tags_full_r[1]);
      end else begin
        l_rate : assert (!held || sys_wvalid);
      end
      c_held : cover (held);
    end
  end

`ifdef FORMAL

  // lemmas for induction
  localparam int unsigned PREFETCH = 3;
  localparam int unsigned RAM_PTR_W = $clog2(WDATA_DEPTH);
  localparam int unsigned ORDER_PTR_W = $clog2(ORDER_DEPTH);
  localparam int unsigned DATA_COUNT_W = $clog2(WDATA_DEPTH + 1);

  logic [1:0] prefetch_count;
  logic [1:0] prefetch_read;
  logic [1:0] prefetch_write;
  logic [PREFETCH-1:0] prefetch_last;
  logic [DATA_COUNT_W-1:0] data_count;
  logic [DATA_COUNT_W-1:0] stored;
  logic pending;
  logic [RAM_PTR_W-1:0] ram_read;
  logic [RAM_PTR_W-1:0] ram_write;
  logic ram_write_late;
  logic [RAM_PTR_W-1:0] ram_write_addr;
  logic [WDATA_DEPTH-1:0] ram_last;
  logic [DATA_COUNT_W-1:0] trailing;
  logic [DATA_COUNT_W-1:0] closed;
  logic [2:0] order_count;
  logic [ORDER_PTR_W-1:0] order_read;
  logic [ORDER_PTR_W-1:0] order_write;
  logic [2:0] order_drain;
  logic [5:0] burst_count;
  logic [$clog2(WR_OUTSTANDING+1)-1:0] tag_count;

  assign prefetch_count = u_burst.wdata_fifo.u_prefetch.count_r;
  assign prefetch_read = u_burst.wdata_fifo.u_prefetch.read_ptr_r;
  assign prefetch_write = u_burst.wdata_fifo.u_prefetch.write_ptr_r;
  assign data_count = u_burst.wdata_fifo.count_r;
  assign stored = u_burst.wdata_fifo.stored_r;
  assign pending = u_burst.wdata_fifo.read_pending_r;
  assign ram_read = u_burst.wdata_fifo.read_ptr_r;
  assign ram_write = u_burst.wdata_fifo.write_ptr_r;
  assign ram_write_late = u_burst.wdata_fifo.u_ram.g_macros.write_r;
  assign ram_write_addr = u_burst.wdata_fifo.u_ram.g_macros.write_addr_r;
  assign trailing = u_burst.held_valid_r ? DATA_COUNT_W'(u_burst.burst_count_r) : '0;
  assign closed = data_count - trailing;
  assign order_count = u_wr.order_fifo.count_r;
  assign order_read = u_wr.order_fifo.read_ptr_r;
  assign order_write = u_wr.order_fifo.write_ptr_r;
  assign burst_count = u_burst.burst_fifo.count_r;
  assign tag_count = u_wr.tag_fifo.count_r;

  for (genvar slot = 0; slot < PREFETCH; slot++) begin : g_prefetch
    assign prefetch_last[slot] = u_burst.wdata_fifo.u_prefetch.storage_r[slot][0];
  end

  // a word written in the last cycle reaches the macro only at the next edge
  for (genvar word = 0; word < WDATA_DEPTH; word++) begin : g_ram
    assign ram_last[word] = (ram_write_late && ram_write_addr == RAM_PTR_W'(word))
        ? u_burst.wdata_fifo.u_ram.g_macros.write_data_r[0]
        : u_burst.wdata_fifo.u_ram.g_macros.g_row_macros[0].g_column[0].u_macro.g_fakeregfile_64x64.u_macro.u_model.memory_r[word][0];
  end

  // each stored word with its place in the queue, counted from the oldest
  logic [PREFETCH-1:0] prefetch_used;
  logic [PREFETCH-1:0][1:0] prefetch_place;
  logic [WDATA_DEPTH-1:0] ram_used;
  logic [WDATA_DEPTH-1:0][DATA_COUNT_W-1:0] ram_place;

  for (genvar slot = 0; slot < PREFETCH; slot++) begin : g_prefetch_place
    assign prefetch_place[slot] = (2'(slot) >= prefetch_read) ? 2'(slot) - prefetch_read
                                                              : 2'(slot + PREFETCH) - prefetch_read;
    assign prefetch_used[slot] = prefetch_place[slot] < prefetch_count;
  end

  for (genvar word = 0; word < WDATA_DEPTH; word++) begin : g_ram_place
    logic [RAM_PTR_W-1:0] offset;
    assign offset = RAM_PTR_W'(word) - ram_read;
    assign ram_used[word] = DATA_COUNT_W'(offset) < stored;
    assign ram_place[word] = DATA_COUNT_W'(offset) + DATA_COUNT_W'(prefetch_count)
                             + DATA_COUNT_W'(pending);
  end

  // burst number of every queued word, carried along as the queue moves it
  localparam int unsigned SEQ_W = 7;

  logic [SEQ_W-1:0] bursts;
  logic [SEQ_W-1:0] head_seq_r;
  logic [SEQ_W-1:0] tail_seq;
  logic [WDATA_DEPTH-1:0][SEQ_W-1:0] ram_seq_r;
  logic [SEQ_W-1:0] read_seq_r;
  logic [PREFETCH-1:0][SEQ_W-1:0] prefetch_seq_r;

  assign bursts   = SEQ_W'(burst_count) + SEQ_W'(order_drain);
  assign tail_seq = head_seq_r + bursts;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) head_seq_r <= '0;
    else if (u_burst.wdata_fifo.pop && u_burst.wdata_fifo.o_data[0])
      head_seq_r <= head_seq_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    for (int word = 0; word < WDATA_DEPTH; word++) begin
      if (u_burst.wdata_fifo.ram_write && ram_write == RAM_PTR_W'(word))
        ram_seq_r[word] <= tail_seq;
    end
    if (u_burst.wdata_fifo.ram_read) read_seq_r <= ram_seq_r[ram_read];
    for (int slot = 0; slot < PREFETCH; slot++) begin
      if (u_burst.wdata_fifo.u_prefetch.push && prefetch_write == 2'(slot)) begin
        prefetch_seq_r[slot] <= pending ? read_seq_r : tail_seq;
      end
    end
  end

  // distance of each word's burst from the oldest queued burst
  logic [PREFETCH-1:0][SEQ_W-1:0] prefetch_distance;
  logic [SEQ_W-1:0] read_distance;
  logic [WDATA_DEPTH-1:0][SEQ_W-1:0] ram_distance;
  logic [SEQ_W-1:0] ram_head_distance;

  for (genvar slot = 0; slot < PREFETCH; slot++) begin : g_prefetch_distance
    assign prefetch_distance[slot] = prefetch_seq_r[slot] - head_seq_r;
  end
  for (genvar word = 0; word < WDATA_DEPTH; word++) begin : g_ram_distance
    assign ram_distance[word] = ram_seq_r[word] - head_seq_r;
  end
  assign read_distance = read_seq_r - head_seq_r;
  assign ram_head_distance = ram_distance[ram_read];

  always_comb begin
    wr_order_t order_entry;
    order_drain = '0;
    for (int entry = 0; entry < ORDER_DEPTH; entry++) begin
      order_entry = u_wr.order_fifo.storage_r[order_read+ORDER_PTR_W'(entry)];
      if (3'(entry) < order_count && order_entry.kind == WR_DRAIN) order_drain = order_drain + 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      // queue bookkeeping
      l_fresh :
      assert (settled_r || (data_count == '0 && !u_burst.held_valid_r && pipe_r == '0
                            && order_count == '0 && burst_count == '0 && tag_count == '0));
      l_data_count : assert (32'(data_count) <= WDATA_DEPTH);
      l_data_parts : assert (32'(data_count) == 32'(stored) + 32'(pending) + 32'(prefetch_count));
      l_prefetch_count : assert (32'(prefetch_count) + 32'(pending) <= PREFETCH);
      l_prefetch_ptr :
      assert (32'(prefetch_write) == (32'(prefetch_read) + 32'(prefetch_count)) % PREFETCH
              && 32'(prefetch_read) < PREFETCH);
      l_ram_ptr : assert (ram_write == ram_read + RAM_PTR_W'(stored));
      l_ram_late :
      assert (!settled_r || !ram_write_late
              || (stored != '0 && ram_write_addr == ram_write - 1'b1
                  && u_burst.wdata_fifo.u_ram.g_macros.compare_addr_r == ram_write_addr));
      l_burst_count : assert (32'(burst_count) <= BURST_DEPTH);
      l_order_count : assert (32'(order_count) <= ORDER_DEPTH);
      l_order_ptr : assert (order_write == order_read + ORDER_PTR_W'(order_count));
      l_tag_count : assert (32'(tag_count) <= WR_OUTSTANDING);
      l_data_room : assert (32'(u_burst.wdata_free) >= 32'(in_flight) + 32'(u_burst.held_valid_r));
      l_burst_room : assert (32'(u_burst.burst_free) >= 32'(in_flight) + 32'(u_burst.held_valid_r));
      l_aw_skid : assert (!u_wr.aw_slice.skid_valid_r);
      l_w_skid : assert (!u_wr.w_slice.skid_valid_r);

      // writes in flight: in the order queue, as a last beat in the W register, or answered
      // and waiting in the registered response
      l_aw_tags :
      assert (32'(tag_count) == 32'(aw_open_r) + 32'(u_wr.aw_slice.out_valid_r)
              + 32'(u_wr.resp_valid_r));
      l_w_tags :
      assert (32'(tag_count) == 32'(order_count) + 32'(w_open_r)
              + 32'(u_wr.w_slice.out_valid_r && u_wr.w_slice.out_data_r[0]) + 32'(u_wr.resp_valid_r));
      if (B_BOUND != 0) l_tags_free : assert (!tags_full && tags_full_r == '0);

      // the beats after the newest last are those of the held beat's burst
      l_trailing : assert (trailing <= data_count);
      l_bursts_closed : assert (bursts == '0 || closed != '0);

      // the W register is fed whenever the queues are near full
      l_prefetch_ahead : assert (32'(stored) <= 1 || 32'(prefetch_count) + 32'(pending) >= 2);
      l_prefetch_supply : assert (prefetch_count != '0 || 32'(data_count) <= 2);
      l_order_empty :
      assert (order_count != '0 || tags_full_r[0]
              || (burst_count <= 6'd1 && 32'(closed) <= BURST_BEATS));
      l_feed :
      assert (u_wr.w_slice_valid || tags_full_r[0]
              || (32'(data_count) <= WDATA_DEPTH - 8 && 32'(burst_count) <= BURST_DEPTH - 8));
    end
  end

  // a word belongs to a closed burst exactly when its burst is older than the open one, the
  // oldest word is of the oldest burst, the next word is of the same burst unless this one is
  // last, and the newest closed word is the last of the newest closed burst
  for (genvar slot = 0; slot < PREFETCH; slot++) begin : g_prefetch_lemma
    localparam int unsigned NEXT = (slot + 1) % PREFETCH;
    logic [DATA_COUNT_W-1:0] place;
    logic [SEQ_W-1:0] distance;
    logic has_next;
    logic [SEQ_W-1:0] next_distance;
    assign place = DATA_COUNT_W'(prefetch_place[slot]);
    assign distance = prefetch_distance[slot];
    always_comb begin
      has_next = 1'b1;
      if (place + 1'b1 < DATA_COUNT_W'(prefetch_count)) next_distance = prefetch_distance[NEXT];
      else if (pending) next_distance = read_distance;
      else begin
        next_distance = ram_head_distance;
        has_next = stored != '0;
      end
    end
    always_comb begin
      if (i_rst_n && prefetch_used[slot]) begin
        l_prefetch_burst : assert (distance <= bursts && (place < closed) == (distance < bursts));
        l_prefetch_open : assert (place < closed || !prefetch_last[slot]);
        l_prefetch_head : assert (place != '0 || distance == '0);
        l_prefetch_next :
        assert (!has_next || next_distance == distance + SEQ_W'(prefetch_last[slot]));
        l_prefetch_newest :
        assert (place != closed - 1'b1 || (prefetch_last[slot] && distance == bursts - 1'b1));
      end
    end
  end

  logic read_last;
  assign read_last = u_burst.wdata_fifo.ram_rdata[0];

  always_comb begin
    if (i_rst_n && pending) begin
      l_read_burst :
      assert (read_distance <= bursts
              && (DATA_COUNT_W'(prefetch_count) < closed) == (read_distance < bursts));
      l_read_open : assert (DATA_COUNT_W'(prefetch_count) < closed || !read_last);
      l_read_head : assert (prefetch_count != '0 || read_distance == '0);
      l_read_next : assert (stored == '0 || ram_head_distance == read_distance + SEQ_W'(read_last));
      l_read_newest :
      assert (DATA_COUNT_W'(prefetch_count) != closed - 1'b1
              || (read_last && read_distance == bursts - 1'b1));
    end
  end

  for (genvar word = 0; word < WDATA_DEPTH; word++) begin : g_ram_lemma
    localparam int unsigned NEXT = (word + 1) % WDATA_DEPTH;
    logic [RAM_PTR_W-1:0] offset;
    assign offset = RAM_PTR_W'(word) - ram_read;
    always_comb begin
      if (i_rst_n && ram_used[word]) begin
        l_ram_burst :
        assert (ram_distance[word] <= bursts
                && (ram_place[word] < closed) == (ram_distance[word] < bursts));
        l_ram_open : assert (ram_place[word] < closed || !ram_last[word]);
        l_ram_head : assert (ram_place[word] != '0 || ram_distance[word] == '0);
        l_ram_next :
        assert (DATA_COUNT_W'(offset) + 1'b1 >= stored
                || ram_distance[NEXT] == ram_distance[word] + SEQ_W'(ram_last[word]));
        l_ram_newest :
        assert (ram_place[word] != closed - 1'b1
                || (ram_last[word] && ram_distance[word] == bursts - 1'b1));
      end
    end
  end

`endif

endmodule
`default_nettype wire
