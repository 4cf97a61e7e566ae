`default_nettype none
module bt_jobq_fetch
  import bt_pkg::*;
  import bt_jobq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ring state from the registers
    input logic                              i_enable,
    input logic  [NUM_RINGS-1:0]             i_ring_enable,
    input addr_t [NUM_RINGS-1:0]             i_ring_base,
    input logic  [NUM_RINGS-1:0][RIDX_W-1:0] i_ring_size,
    input logic  [NUM_RINGS-1:0][RIDX_W-1:0] i_ring_tail,
    input logic  [NUM_RINGS-1:0]             i_ring_halted,
    input logic  [NUM_RINGS-1:0]             i_ring_restart,

    // descriptor reads
    output logic                   o_desc_req_valid,
    input  logic                   i_desc_req_ready,
    output addr_t                  o_desc_req_addr,
    input  logic                   i_desc_rsp_valid,
    input  logic  [SYS_DATA_W-1:0] i_desc_rsp_data,
    input  logic                   i_desc_rsp_last,
    input  logic                   i_desc_rsp_err,
    output logic                   o_desc_rd_err_valid,
    output ring_t                  o_desc_rd_err_ring,

    // job identifiers
    input  logic    i_id_avail,
    input  job_id_t i_id,
    output logic    o_id_take,
    output ring_t   o_take_ring,
    output logic [RIDX_W-1:0] o_take_index,
    output logic    o_drop_valid,
    output job_id_t o_drop_job,

    // fetched descriptors, in ring order per ring
    output logic     o_fetched_valid,
    input  logic     i_fetched_ready,
    output fetched_t o_fetched
);

  localparam int unsigned COUNT_W = $clog2(DESC_READS + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DESC_READS);
  localparam int unsigned DESC_W = DESC_BYTES * 8;

  typedef logic [RIDX_W-1:0] index_t;
  typedef logic [READ_W-1:0] slot_t;

  // fetch pointers and local halt
  index_t  [NUM_RINGS-1:0] fetch_ptr_r;
  index_t  [NUM_RINGS-1:0] fetch_ptr_nxt;
  logic    [NUM_RINGS-1:0] halt_r;
  logic    [NUM_RINGS-1:0] halt_nxt;

  // read slots, allocated when a request is loaded and freed when the parser takes them
  ring_t                   slot_ring_r    [DESC_READS];
  index_t                  slot_index_r   [DESC_READS];
  job_id_t                 slot_job_r     [DESC_READS];
  logic                    slot_stale_r   [DESC_READS];
  logic                    slot_stale_nxt [DESC_READS];
  logic                    slot_err_r     [DESC_READS];
  logic                    slot_done_r    [DESC_READS];
  logic                    slot_busy_r    [DESC_READS];
  logic    [   DESC_W-1:0] slot_data_r    [DESC_READS];
  slot_t                   alloc_ptr_r;
  slot_t                   rsp_ptr_r;
  slot_t                   pop_ptr_r;
  logic    [DESC_READS-1:0] pop_sel_r;
  logic    [  COUNT_W-1:0] used_r;
  logic                    beat_r;
  logic                    beat_err_r;

  // request register
  logic                    req_valid_r;
  addr_t                   req_addr_r;

  // descriptor addresses of each ring's fetch pointer and its successor, a cycle old
  addr_t   [NUM_RINGS-1:0] base_r;
  index_t  [NUM_RINGS-1:0] step_index;
  addr_t   [NUM_RINGS-1:0] ptr_addr_r;
  addr_t   [NUM_RINGS-1:0] step_addr_r;
  logic    [NUM_RINGS-1:0] step_wraps_r;
  logic    [NUM_RINGS-1:0] stepped_r;
  logic    [NUM_RINGS-1:0] restarted_r;
  addr_t   [NUM_RINGS-1:0] ring_addr;

  logic    [NUM_RINGS-1:0] eligible;
  // the arbiter's index is used, its one-hot grant is not
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [NUM_RINGS-1:0] grant;
  /* verilator lint_on UNUSEDSIGNAL */
  ring_t                   grant_ring;
  logic                    can_load;
  logic                    load;
  index_t                  load_index;

  logic                    rsp_last;
  ring_t                   rsp_ring;
  logic                    rsp_failed;
  logic                    error_event;
  logic                    rd_err_valid_r;
  ring_t                   rd_err_ring_r;

  logic                    head_ready;
  logic                    head_drop;
  logic                    pop;

  // ring choice
  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      eligible[ring] = i_enable && i_ring_enable[ring] && !i_ring_halted[ring] && !halt_r[ring]
          && !i_ring_restart[ring] && (fetch_ptr_r[ring] != i_ring_tail[ring]);
    end
  end

  // no request is loaded in the cycle of a failing response, so none slips past the halt
  assign can_load = (!req_valid_r || i_desc_req_ready) && (used_r != FULL) && i_id_avail
      && !error_event;
  assign load = can_load && (eligible != '0);

  bt_rr_arb #(
      .N(NUM_RINGS)
  ) u_ring_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (eligible),
      .i_accept     (can_load),
      .o_grant      (grant),
      .o_grant_index(grant_ring)
  );

  assign load_index = fetch_ptr_r[grant_ring];
  assign o_id_take = load;
  assign o_take_ring = grant_ring;
  assign o_take_index = load_index;

  // responses
  assign rsp_last = i_desc_rsp_valid && i_desc_rsp_last;
  assign rsp_ring = slot_ring_r[rsp_ptr_r];
  assign rsp_failed = beat_err_r || i_desc_rsp_err;
  assign error_event = rsp_last && rsp_failed && !slot_stale_r[rsp_ptr_r]
      && !i_ring_restart[rsp_ring];

  always_comb begin
    fetch_ptr_nxt = fetch_ptr_r;
    halt_nxt = halt_r;
    for (int slot = 0; slot < DESC_READS; slot++) begin
      slot_stale_nxt[slot] = slot_stale_r[slot];
    end

    if (load) begin
      fetch_ptr_nxt[grant_ring]   = step_index[grant_ring];
      slot_stale_nxt[alloc_ptr_r] = 1'b0;
    end

    // a failed read halts its ring and drops every younger read of that ring
    if (error_event) begin
      halt_nxt[rsp_ring] = 1'b1;
      for (int slot = 0; slot < DESC_READS; slot++) begin
        if (slot_busy_r[slot] && !slot_done_r[slot] && slot_ring_r[slot] == rsp_ring) begin
          slot_stale_nxt[slot] = 1'b1;
        end
      end
    end

    // a restart drops the ring's reads still in flight
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      if (i_ring_restart[ring]) begin
        fetch_ptr_nxt[ring] = '0;
        halt_nxt[ring] = 1'b0;
        for (int slot = 0; slot < DESC_READS; slot++) begin
          if (slot_busy_r[slot] && !slot_done_r[slot] && slot_ring_r[slot] == ring_t'(ring)) begin
            slot_stale_nxt[slot] = 1'b1;
          end
        end
      end
    end
  end

  // The base is registered and added to every ring's pointer and to the next index a cycle
  // ahead, and the grant only selects. A ring loaded in the last cycle takes the next
  // address, or its base when the pointer wrapped or the ring restarted. The sums lag
  // RING_BASE by two cycles, which is safe because the base may change only while its ring
  // is disabled, and the enable that follows takes longer to arrive.
  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      step_index[ring] = (fetch_ptr_r[ring] + 1'b1 == i_ring_size[ring]) ? '0
          : fetch_ptr_r[ring] + 1'b1;
      if (restarted_r[ring] || (stepped_r[ring] && step_wraps_r[ring])) begin
        ring_addr[ring] = base_r[ring];
      end else if (stepped_r[ring]) begin
        ring_addr[ring] = step_addr_r[ring];
      end else begin
        ring_addr[ring] = ptr_addr_r[ring];
      end
    end
  end

  // Head of the slots. Its flags are chosen by a one-hot copy of the pointer, because the
  // binary one selects the descriptor words and is late behind their fan-out.
  always_comb begin
    head_ready = 1'b0;
    head_drop  = 1'b0;
    for (int slot = 0; slot < DESC_READS; slot++) begin
      head_ready = head_ready || (pop_sel_r[slot] && slot_done_r[slot]);
      head_drop  = head_drop || (pop_sel_r[slot] && (slot_stale_r[slot] || slot_err_r[slot]));
    end
    head_ready = head_ready && (used_r != '0);
  end
  assign o_fetched_valid = head_ready && !head_drop;
  assign o_fetched.desc = desc_t'(slot_data_r[pop_ptr_r]);
  assign o_fetched.ring = slot_ring_r[pop_ptr_r];
  assign o_fetched.index = slot_index_r[pop_ptr_r];
  assign o_fetched.job = slot_job_r[pop_ptr_r];
  assign o_drop_valid = head_ready && head_drop;
  assign o_drop_job = slot_job_r[pop_ptr_r];
  assign pop = o_drop_valid || (o_fetched_valid && i_fetched_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ptr_r <= '0;
      stepped_r <= '0;
      restarted_r <= '0;
      halt_r <= '0;
      alloc_ptr_r <= '0;
      rsp_ptr_r <= '0;
      pop_ptr_r <= '0;
      pop_sel_r <= DESC_READS'(1);
      used_r <= '0;
      beat_r <= 1'b0;
      beat_err_r <= 1'b0;
      req_valid_r <= 1'b0;
      rd_err_valid_r <= 1'b0;
      for (int slot = 0; slot < DESC_READS; slot++) begin
        slot_stale_r[slot] <= 1'b0;
        slot_err_r[slot]   <= 1'b0;
        slot_done_r[slot]  <= 1'b0;
        slot_busy_r[slot]  <= 1'b0;
      end
    end else begin
      fetch_ptr_r <= fetch_ptr_nxt;
      stepped_r <= load ? NUM_RINGS'(1) << grant_ring : '0;
      restarted_r <= i_ring_restart;
      halt_r <= halt_nxt;
      rd_err_valid_r <= error_event;
      for (int slot = 0; slot < DESC_READS; slot++) begin
        slot_stale_r[slot] <= slot_stale_nxt[slot];
      end

      // request register
      if (load) begin
        req_valid_r <= 1'b1;
      end else if (i_desc_req_ready) begin
        req_valid_r <= 1'b0;
      end

      // allocation
      if (load) begin
        slot_busy_r[alloc_ptr_r] <= 1'b1;
        slot_done_r[alloc_ptr_r] <= 1'b0;
        slot_err_r[alloc_ptr_r] <= 1'b0;
        alloc_ptr_r <= alloc_ptr_r + 1'b1;
      end

      // response beats
      if (i_desc_rsp_valid) begin
        beat_r <= !i_desc_rsp_last;
        beat_err_r <= !i_desc_rsp_last && rsp_failed;
        if (i_desc_rsp_last) begin
          slot_done_r[rsp_ptr_r] <= 1'b1;
          slot_err_r[rsp_ptr_r] <= rsp_failed;
          rsp_ptr_r <= rsp_ptr_r + 1'b1;
        end
      end

      if (pop) begin
        pop_ptr_r <= pop_ptr_r + 1'b1;
        pop_sel_r <= {pop_sel_r[DESC_READS-2:0], pop_sel_r[DESC_READS-1]};
        slot_done_r[pop_ptr_r] <= 1'b0;
        slot_busy_r[pop_ptr_r] <= 1'b0;
      end

      if (load && !pop) begin
        used_r <= used_r + 1'b1;
      end else if (pop && !load) begin
        used_r <= used_r - 1'b1;
      end
    end
  end

  // slot owners and the failing ring
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_wraps_r  <= '0;
      rd_err_ring_r <= '0;
      for (int slot = 0; slot < DESC_READS; slot++) begin
        slot_ring_r[slot]  <= '0;
        slot_index_r[slot] <= '0;
        slot_job_r[slot]   <= '0;
      end
    end else begin
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        step_wraps_r[ring] <= step_index[ring] == '0;
      end
      if (load) begin
        slot_ring_r[alloc_ptr_r]  <= grant_ring;
        slot_index_r[alloc_ptr_r] <= load_index;
        slot_job_r[alloc_ptr_r]   <= i_id;
      end
      if (error_event) begin
        rd_err_ring_r <= rsp_ring;
      end
    end
  end

  // The addresses and descriptor words are data without reset. The addresses are rebuilt
  // from the inputs in every cycle and checked against them at each load (ring_address), and
  // a slot's words are read only once its response is complete (fetched_complete).
  always_ff @(posedge i_clk) begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      base_r[ring]      <= i_ring_base[ring];
      ptr_addr_r[ring]  <= base_r[ring] + addr_t'({fetch_ptr_r[ring], 6'b0});
      step_addr_r[ring] <= base_r[ring] + addr_t'({fetch_ptr_r[ring] + 1'b1, 6'b0});
    end
    if (load) begin
      req_addr_r <= ring_addr[grant_ring];
    end
    if (i_desc_rsp_valid) begin
      if (beat_r) begin
        slot_data_r[rsp_ptr_r][DESC_W-1:SYS_DATA_W] <= i_desc_rsp_data;
      end else begin
        slot_data_r[rsp_ptr_r][SYS_DATA_W-1:0] <= i_desc_rsp_data;
      end
    end
  end

  assign o_desc_req_valid = req_valid_r;
  assign o_desc_req_addr = req_addr_r;
  assign o_desc_rd_err_valid = rd_err_valid_r;
  assign o_desc_rd_err_ring = rd_err_ring_r;

`ifndef SYNTHESIS
  pop_select_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_sel_r == DESC_READS'(1) << pop_ptr_r)
  else $error("one-hot head pointer out of step");

  logic [COUNT_W-1:0] waiting;
  always_comb begin
    waiting = '0;
    for (int slot = 0; slot < DESC_READS; slot++) begin
      waiting = waiting + COUNT_W'(slot_done_r[slot]);
    end
  end

  request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_req_valid && !i_desc_req_ready |=> o_desc_req_valid && $stable(
      o_desc_req_addr
  ))
  else $error("descriptor request changed while stalled");

  response_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_rsp_valid |-> slot_busy_r[rsp_ptr_r] && !slot_done_r[rsp_ptr_r])
  else $error("descriptor response without a reserved slot");

  two_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_rsp_valid |-> i_desc_rsp_last == beat_r)
  else $error("descriptor response is not two beats");

  slots_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= FULL && waiting <= used_r)
  else $error("descriptor slot count out of range");

  fetch_below_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load |-> load_index < i_ring_size[grant_ring] || i_ring_size[grant_ring] == '0)
  else $error("fetch pointer past the ring size");

  ring_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load |-> ring_addr[grant_ring] == i_ring_base[grant_ring] + addr_t'({load_index, 6'b0}))
  else $error("descriptor address differs from base plus index");

  fetched_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_ready |-> slot_busy_r[pop_ptr_r] && !(pop_ptr_r == rsp_ptr_r && beat_r))
  else $error("descriptor slot read before both beats arrived");

  fetched_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetched_valid && !i_fetched_ready |=> o_fetched_valid && $stable(
      o_fetched
  ))
  else $error("fetched descriptor changed while stalled");
`endif

endmodule
`default_nettype wire
