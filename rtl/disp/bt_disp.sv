`default_nettype none
module bt_disp
  import bt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // tasks in job order
    input  logic  i_task_valid,
    output logic  o_task_ready,
    input  task_t i_task,

    // packing control, sampled when a pack opens
    input logic      i_pack_enable,
    input pack_log_t i_pack_max_log,

    // abort broadcast, and the identifier of a job that has completed
    input logic    i_abort_valid,
    input job_id_t i_abort_job,
    input logic    i_job_free_valid,
    input job_id_t i_job_free_id,
    output logic [JOB_SLOTS-1:0] o_abort_mask,

    // dispatched block, one valid per receiver, raised only when every receiver is ready
    output blk_t                 o_blk,
    output logic                 o_ingest_blk_valid,
    input  logic                 i_ingest_blk_ready,
    output logic                 o_rrec_blk_valid,
    input  logic                 i_rrec_blk_ready,
    output logic                 o_harq_blk_valid,
    input  logic                 i_harq_blk_ready,
    output logic [NUM_CORES-1:0] o_core_blk_valid,
    input  logic [NUM_CORES-1:0] i_core_blk_ready,
    output logic                 o_out_blk_valid,
    input  logic                 i_out_blk_ready,
    output logic                 o_out_blk_skip,

    // pack close, to the pack's core and bt_out together
    output logic        [NUM_CORES-1:0] o_core_close_valid,
    input  logic        [NUM_CORES-1:0] i_core_close_ready,
    output logic                        o_out_close_valid,
    input  logic                        i_out_close_ready,
    output pack_close_t                 o_close,

    // state of the cores
    input logic  [NUM_CORES-1:0] i_core_busy,
    input work_t [NUM_CORES-1:0] i_core_work_left,
    input logic  [NUM_CORES-1:0] i_core_pack_start,
    input logic  [NUM_CORES-1:0] i_core_pack_start_buffer,

    // reorder slots return in order, one per pack, blocks return after write-back
    input logic  i_rob_free_valid,
    input logic  i_release_valid,
    input core_t i_release_core,
    input logic  i_release_buffer,

    // completion routing
    input  logic       [NUM_CORES-1:0] i_done_valid,
    output logic       [NUM_CORES-1:0] o_done_ready,
    input  core_done_t [NUM_CORES-1:0] i_done,
    output logic                       o_status_valid,
    input  logic                       i_status_ready,
    output blkid_t                     o_status_blk,
    output cb_status_t                 o_status,
    output logic                       o_wb_valid,
    input  logic                       i_wb_ready,
    output blkid_t                     o_wb_blk,
    output core_t                      o_wb_core,
    output logic                       o_wb_buffer,
    output logic                       o_wb_cancel,
    output logic                       o_wb_aborted
);

  localparam int unsigned COUNT_W = $clog2(ROB_SLOTS + 1);
  localparam int unsigned HARQ_BEAT_LOG = 6;

  // widest lifting size for each slot count, by log2 of the count
  localparam logic [ZC_W-1:0] ZC_LIMIT_1 = ZC_W'(LANES);
  localparam logic [ZC_W-1:0] ZC_LIMIT_2 = ZC_W'(LANES / 2);
  localparam logic [ZC_W-1:0] ZC_LIMIT_4 = ZC_W'(LANES / 4);
  localparam logic [ZC_W-1:0] ZC_LIMIT_8 = ZC_W'(LANES / 8);

  // reorder slots and aborts
  rob_t alloc_r;
  logic [COUNT_W-1:0] used_r;
  logic [JOB_SLOTS-1:0] abort_r;

  // open pack
  logic open_r;
  rob_t pack_rob_r;
  core_t pack_core_r;
  logic pack_buffer_r;
  logic pack_bg2_r;
  pack_log_t pack_log_r;
  pack_count_t pack_count_r;
  logic [ZC_W-1:0] pack_zc_limit_r;

  // pending close
  logic close_valid_r;
  logic close_core_r;
  pack_close_t close_r;

  logic [NUM_CORES-1:0][1:0] held;
  logic [NUM_CORES-1:0] waiting;
  logic [NUM_CORES-1:0][WORK_W:0] waiting_work;
  logic region_writes;
  logic head_known;
  logic region_overlap;

  // work of each core, the running pack's as reported and the waiting packs'
  work_t [NUM_CORES-1:0] work_r;
  logic [NUM_CORES-1:0][WORK_W:0] load;
  logic [NUM_CORES-1:0] core_work;

  // abort mask entry of the head task, from its second cycle on
  logic head_abort_r;
  logic head_abort_next;
  logic abort_any;
  logic abort_wait;
  logic abort_now;

  logic aborted;
  logic short_path;
  logic slot_free;
  logic front_ready;
  pack_log_t task_log;
  pack_log_t new_log;
  logic [ZC_W-1:0] new_zc_limit;
  logic same_kind;
  logic region_check;
  logic region_wait;
  logic region_hit;
  logic [NUM_CORES-1:0] core_free;
  logic [NUM_CORES-1:0] own_core;
  logic close_core_rule;
  logic close_task_rule;
  logic close_reason;
  logic close_fire;
  logic close_free;
  logic close_open;
  logic join_full;
  logic join_go;
  logic open_go;
  logic skip_go;
  logic dispatch;
  logic dispatch_normal;
  logic close_set;
  logic close_set_core;
  pack_close_t close_nxt;

  logic [NUM_CORES-1:0] candidate;
  logic [NUM_CORES-1:0] idle_req;
  logic [NUM_CORES-1:0] idle_grant;
  logic [NUM_CORES-1:0] least_grant;
  logic [NUM_CORES-1:0] new_grant;
  logic [NUM_CORES-1:0] low_held;
  core_t idle_core;
  core_t least_core;
  core_t new_core;
  logic new_buffer;
  logic use_idle;
  core_t core;
  logic buffer;
  lane_slot_t lane_slot;

  logic free_valid;
  core_t free_done_core;
  logic free_done_buffer;

  // The mask entry of the head's job is read through a register. While any bit of the mask is
  // set, a new head therefore waits one cycle, which keeps the mask read off the task ready. An
  // abort in this cycle already counts, and the register takes this cycle's abort and free.
  assign abort_now = i_abort_valid && i_abort_job == i_task.job.job;
  assign head_abort_next = (abort_r[i_task.job.job] || abort_now)
      && !(i_job_free_valid && i_job_free_id == i_task.job.job);
  assign abort_any = |abort_r;
  assign abort_wait = abort_any && !head_known;
  assign aborted = (head_known && head_abort_r) || abort_now;
  assign short_path = i_task.job.desc_err || aborted;

  assign slot_free = used_r != COUNT_W'(ROB_SLOTS);
  assign front_ready = i_ingest_blk_ready && i_rrec_blk_ready && i_harq_blk_ready;

  // slots for a pack the task would open
  always_comb begin
    if (i_task.job.zc <= ZC_LIMIT_8) task_log = pack_log_t'(3);
    else if (i_task.job.zc <= ZC_LIMIT_4) task_log = pack_log_t'(2);
    else if (i_task.job.zc <= ZC_LIMIT_2) task_log = pack_log_t'(1);
    else task_log = pack_log_t'(0);

    if (!i_pack_enable) new_log = '0;
    else if (i_pack_max_log < task_log) new_log = i_pack_max_log;
    else new_log = task_log;

    case (new_log)
      pack_log_t'(3): new_zc_limit = ZC_LIMIT_8;
      pack_log_t'(2): new_zc_limit = ZC_LIMIT_4;
      pack_log_t'(1): new_zc_limit = ZC_LIMIT_2;
      default: new_zc_limit = ZC_LIMIT_1;
    endcase
  end

  // join test against the open pack
  assign same_kind = !short_path && i_task.job.bg2 == pack_bg2_r
      && i_task.job.zc <= pack_zc_limit_r;
  assign region_check = i_task.job.harq_en && !i_task.job.new_data && region_writes;
  assign region_wait = region_check && !head_known;
  assign region_hit = region_check && head_known && region_overlap;

  // A free core elsewhere, or an own core with nothing to decode, ends the pack so that no core
  // waits on it. A closed pack that has not reached the core's work figure keeps a core busy.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core_free[c] = !(&held[c]) && !i_core_busy[c] && !waiting[c];
      own_core[c]  = pack_core_r == core_t'(c);
    end
  end

  assign close_core_rule = |(core_free & ~own_core)
      || (!i_core_busy[pack_core_r] && !waiting[pack_core_r]);
  assign close_task_rule = i_task_valid && (!same_kind || region_hit);
  assign close_reason = close_core_rule || close_task_rule;

  // close register
  assign close_fire = close_valid_r && i_out_close_ready
      && (!close_core_r || i_core_close_ready[close_r.core]);
  assign close_free = !close_valid_r || close_fire;

  // The reported work passes a register, so that the placement depends on registers only.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      work_r <= '0;
    end else begin
      work_r <= i_core_work_left;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core_work[c] = i_core_work_left[c] != '0;
      load[c] = {1'b0, work_r[c]} + waiting_work[c];
    end
  end

  // placement of a new pack, an idle core first, else the least work
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      candidate[c] = i_core_blk_ready[c] && !(&held[c]);
      idle_req[c]  = i_core_blk_ready[c] && held[c] == 2'b00;
      low_held[c]  = held[c][0];
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      least_grant[c] = candidate[c];
      for (int d = 0; d < NUM_CORES; d++) begin
        if (d < c && candidate[d] && !(load[c] < load[d])) begin
          least_grant[c] = 1'b0;
        end
        if (d > c && candidate[d] && load[d] < load[c]) begin
          least_grant[c] = 1'b0;
        end
      end
    end
    least_core = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (least_grant[c]) least_core = core_t'(c);
    end
  end

  bt_rr_arb #(
      .N(NUM_CORES)
  ) idle_arb (
      .i_clk,
      .i_rst_n,
      .i_req(idle_req),
      .i_accept(open_go && use_idle),
      .o_grant(idle_grant),
      .o_grant_index(idle_core)
  );

  // An idle core has buffer 0 free. Otherwise the one-hot grant picks the owner bit of buffer
  // 0, which keeps the core index off this path.
  assign use_idle = |idle_req;
  assign new_core = use_idle ? idle_core : least_core;
  assign new_grant = use_idle ? idle_grant : least_grant;
  assign new_buffer = !use_idle && |(least_grant & low_held);

  // dispatch, by the state of the open pack
  assign close_open = open_r && close_reason && close_free;
  assign join_full = pack_count_r + 1'b1 == pack_count_t'(1) << pack_log_r;
  assign join_go = open_r && i_task_valid && !close_reason && !region_wait && !abort_wait
      && front_ready && i_out_blk_ready && i_core_blk_ready[pack_core_r]
      && (!join_full || close_free);
  assign open_go = !open_r && i_task_valid && !short_path && !abort_wait && slot_free
      && front_ready && i_out_blk_ready && |candidate && (new_log != '0 || close_free);
  assign skip_go = !open_r && i_task_valid && short_path && !abort_wait && slot_free
      && i_out_blk_ready && close_free;

  assign o_task_ready = join_go || open_go || skip_go;
  assign dispatch = o_task_ready;
  assign dispatch_normal = join_go || open_go;

  assign core = open_r ? pack_core_r : new_core;
  assign buffer = open_r ? pack_buffer_r : new_buffer;
  assign lane_slot = open_r ? lane_slot_t'(pack_count_r) : '0;

  // A skipped block reaches bt_out alone, which ignores the core, buffer and harq_read
  // fields, so they are left unmasked to keep the abort check off them.
  always_comb begin
    o_blk = '0;
    o_blk.task_info = i_task;
    o_blk.rob = open_r ? pack_rob_r : alloc_r;
    o_blk.pack.first = !open_r;
    o_blk.pack.slots_log = open_r ? pack_log_r : (short_path ? '0 : new_log);
    o_blk.pack.lane_slot = lane_slot;
    o_blk.core = core;
    o_blk.buffer = buffer;
    o_blk.harq_read = i_task.job.harq_en && !i_task.job.new_data;
  end

  assign o_out_blk_valid = dispatch;
  assign o_out_blk_skip = short_path;
  assign o_ingest_blk_valid = dispatch_normal;
  assign o_rrec_blk_valid = dispatch_normal;
  assign o_harq_blk_valid = dispatch_normal;

  always_comb begin
    o_core_blk_valid = '0;
    if (join_go) o_core_blk_valid = own_core;
    if (open_go) o_core_blk_valid = new_grant;
  end

  // A short-path task forms a pack of its own, whose close goes to bt_out alone.
  assign close_set_core = close_open || (join_go && join_full) || (open_go && new_log == '0);
  assign close_set = close_set_core || skip_go;

  always_comb begin
    close_nxt = '0;
    if (open_r) begin
      close_nxt.rob = pack_rob_r;
      close_nxt.core = pack_core_r;
      close_nxt.buffer = pack_buffer_r;
      close_nxt.count = close_open ? pack_count_r : pack_count_r + 1'b1;
    end else begin
      close_nxt.rob = alloc_r;
      close_nxt.core = skip_go ? '0 : new_core;
      close_nxt.buffer = skip_go ? 1'b0 : new_buffer;
      close_nxt.count = pack_count_t'(1);
    end
  end

  assign o_out_close_valid = close_fire;
  assign o_core_close_valid = close_fire && close_core_r ? NUM_CORES'(1) << close_r.core : '0;
  assign o_close = close_r;

  assign o_abort_mask = abort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= '0;
      used_r <= '0;
      abort_r <= '0;
      open_r <= 1'b0;
      pack_rob_r <= '0;
      pack_core_r <= '0;
      pack_buffer_r <= 1'b0;
      pack_bg2_r <= 1'b0;
      pack_log_r <= '0;
      pack_count_r <= '0;
      pack_zc_limit_r <= '0;
      close_valid_r <= 1'b0;
      close_core_r <= 1'b0;
      close_r <= '0;
      head_abort_r <= 1'b0;
    end else begin
      if (open_go || skip_go) alloc_r <= alloc_r + 1'b1;
      used_r <= used_r + COUNT_W'(open_go || skip_go) - COUNT_W'(i_rob_free_valid);

      // open pack
      if (open_go && new_log != '0) begin
        open_r <= 1'b1;
        pack_rob_r <= alloc_r;
        pack_core_r <= new_core;
        pack_buffer_r <= new_buffer;
        pack_bg2_r <= i_task.job.bg2;
        pack_log_r <= new_log;
        pack_count_r <= pack_count_t'(1);
        pack_zc_limit_r <= new_zc_limit;
      end else if (close_open || (join_go && join_full)) begin
        open_r <= 1'b0;
      end else if (join_go) begin
        pack_count_r <= pack_count_r + 1'b1;
      end

      if (close_set) begin
        close_valid_r <= 1'b1;
        close_core_r <= close_set_core;
        close_r <= close_nxt;
      end else if (close_fire) begin
        close_valid_r <= 1'b0;
      end

      if (i_abort_valid) abort_r[i_abort_job] <= 1'b1;
      if (i_job_free_valid) abort_r[i_job_free_id] <= 1'b0;
      head_abort_r <= head_abort_next;
    end
  end

  bt_disp_buf buffers (
      .i_clk,
      .i_rst_n,
      .i_dispatch(dispatch_normal),
      .i_dispatch_first(open_go),
      .i_dispatch_core(core),
      .i_dispatch_buffer(buffer),
      .i_dispatch_limit(i_task.job.iter_limit),
      .i_dispatch_bg2(i_task.job.bg2),
      .i_close(close_set_core),
      .i_close_core(close_nxt.core),
      .i_close_buffer(close_nxt.buffer),
      .i_sent(close_fire && close_core_r),
      .i_sent_core(close_r.core),
      .i_sent_buffer(close_r.buffer),
      .i_pack_start(i_core_pack_start),
      .i_pack_start_buffer(i_core_pack_start_buffer),
      .i_core_busy,
      .i_core_work(core_work),
      .i_release_valid,
      .i_release_core,
      .i_release_buffer,
      .i_free_valid(free_valid),
      .i_free_core(free_done_core),
      .i_free_buffer(free_done_buffer),
      .o_held(held),
      .o_waiting(waiting),
      .o_waiting_work(waiting_work)
  );

  bt_disp_region regions (
      .i_clk,
      .i_rst_n,
      .i_task_valid,
      .i_task_ready(o_task_ready),
      .i_task_harq_start(i_task.harq_addr[ADDR_W-1:HARQ_BEAT_LOG]),
      .i_task_harq_beats(i_task.job.harq_beats),
      .i_task_harq_en(i_task.job.harq_en),
      .i_dispatch(dispatch_normal),
      .i_dispatch_first(open_go),
      .i_dispatch_slot(lane_slot),
      .o_writes(region_writes),
      .o_known(head_known),
      .o_overlap(region_overlap)
  );

  bt_disp_done done_route (
      .i_clk,
      .i_rst_n,
      .i_buffer_write(dispatch_normal),
      .i_buffer_core(core),
      .i_buffer(buffer),
      .i_buffer_slot(lane_slot),
      .i_buffer_harq_en(i_task.job.harq_en),
      .i_buffer_single(i_task.job.c == cb_t'(1)),
      .i_buffer_job(i_task.job.job),
      .i_buffer_aborted(head_abort_next),
      .i_abort_mask(abort_r),
      .i_abort_valid,
      .i_abort_job,
      .i_job_free_valid,
      .i_job_free_id,
      .i_done_valid,
      .o_done_ready,
      .i_done,
      .o_status_valid,
      .i_status_ready,
      .o_status_blk,
      .o_status,
      .o_wb_valid,
      .i_wb_ready,
      .o_wb_blk,
      .o_wb_core,
      .o_wb_buffer,
      .o_wb_cancel,
      .o_wb_aborted,
      .o_free_valid(free_valid),
      .o_free_core(free_done_core),
      .o_free_buffer(free_done_buffer)
  );

`ifndef SYNTHESIS
  lane_slot_t last_slot_r;
  rob_t last_rob_r;
  rob_t oldest_r;
  logic [ROB_SLOTS-1:0] closed_r;
  rob_t close_age;

  assign close_age = close_nxt.rob - oldest_r;

  // one close per reorder slot, sent before bt_out returns the slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oldest_r <= '0;
      closed_r <= '0;
    end else begin
      if (i_rob_free_valid) begin
        oldest_r <= oldest_r + 1'b1;
        closed_r[oldest_r] <= 1'b0;
      end
      if (close_set) closed_r[close_nxt.rob] <= 1'b1;
    end
  end

  bt_rob_close_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_set |-> !closed_r[close_nxt.rob]);
  bt_rob_free_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rob_free_valid |-> closed_r[oldest_r] && !(close_valid_r && close_r.rob == oldest_r));
  bt_rob_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_set |-> 32'(close_age) < 32'(used_r) + 32'(open_go || skip_go));

  always_ff @(posedge i_clk) begin
    if (dispatch_normal) begin
      last_slot_r <= o_blk.pack.lane_slot;
      last_rob_r  <= o_blk.rob;
    end
  end

  bt_task_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_task_valid && !o_task_ready |=> i_task_valid && $stable(
      i_task
  ));
  bt_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_r) <= ROB_SLOTS);
  bt_slot_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rob_free_valid |-> used_r != '0);
  bt_open_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r |-> used_r != '0);
  bt_pack_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_r |-> pack_count_r != '0 && pack_count_r < pack_count_t'(1) << pack_log_r);
  bt_close_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_valid_r |-> close_r.count != '0 && 32'(close_r.count) <= PACK_SLOTS);
  bt_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dispatch_normal && !o_blk.pack.first
      |-> o_blk.rob == last_rob_r && o_blk.pack.lane_slot == last_slot_r + 1'b1);
  bt_lane_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dispatch && o_blk.pack.first |-> o_blk.pack.lane_slot == '0);
  bt_join_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    join_go |-> i_task.job.bg2 == pack_bg2_r
        && i_task.job.zc <= (ZC_W'(LANES) >> pack_log_r));
  bt_one_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_set |-> close_free);
  bt_close_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_valid_r && !close_fire |=> close_valid_r && $stable(
      close_r
  ) && $stable(
      close_core_r
  ));
  bt_close_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_out_close_valid |-> i_out_close_ready && (o_core_close_valid & ~i_core_close_ready) == '0);
  bt_close_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_core_close_valid));
  bt_close_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_core_close_valid != '0 |-> o_out_close_valid);
  bt_dispatch_free_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_go |-> !held[core][buffer]);
  bt_buffer_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_go |-> buffer == held[core][0]);
  bt_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dispatch_normal |-> $onehot(
      o_core_blk_valid
  ) && o_core_blk_valid[core]);
  bt_least_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) candidate != '0 |-> $onehot(
      least_grant
  ));
  bt_same_cycle_valids :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ingest_blk_valid |-> o_rrec_blk_valid && o_harq_blk_valid && o_out_blk_valid);
  bt_blk_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ingest_blk_valid |-> front_ready && i_out_blk_ready && (o_core_blk_valid & ~i_core_blk_ready) == '0);

  // close reasons and pack sizes
  bt_cover_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) join_go && join_full);
  bt_cover_single :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) open_go && new_log == '0);
  bt_cover_no_join :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    close_open && i_task_valid && !same_kind && !short_path);
  bt_cover_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close_open && i_task_valid && short_path);
  bt_cover_region :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close_open && region_hit);
  bt_cover_other_core :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close_open && |(core_free & ~own_core));
  bt_cover_own_core :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    close_open && !i_core_busy[pack_core_r] && !waiting[pack_core_r]);

  // waiting packs: an idle own core that holds one, and a placement that they decide
  logic [NUM_CORES-1:0] reported_less;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      reported_less[c] = candidate[c] && work_r[c] < work_r[new_core];
    end
  end

  bt_cover_own_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    open_r && !i_core_busy[pack_core_r] && waiting[pack_core_r] && !close_reason);
  bt_cover_waiting_place :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    open_go && !use_idle && reported_less != '0);
  bt_cover_abort_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_task_valid && abort_wait);
  for (genvar log = 0; log <= PACK_W; log++) begin : g_cover_slots
    bt_cover_slots :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) open_go && new_log == pack_log_t'(log));
  end
`endif

endmodule
`default_nettype wire
