`default_nettype none
module bt_core_pack
  import bt_pkg::*;
  import bt_dec_pkg::*;
#(
    parameter int unsigned CORE_ID = 0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // dispatched blocks
    input  logic                        i_blk_valid,
    output logic                        o_blk_ready,
    input  blk_t                        i_blk,
    // end of a pack's dispatch
    input  logic                        i_close_valid,
    output logic                        o_close_ready,
    input  pack_close_t                 i_close,
    // abort
    input  logic                        i_abort_valid,
    input  job_id_t                     i_abort_job,
    input  logic        [JOB_SLOTS-1:0] i_abort_mask,
    // next block to fill, popped when its buffer holds it
    output logic                        o_load_valid,
    input  logic                        i_load_ready,
    output blk_t                        o_load_blk,
    // pack to the decoder
    output logic                        o_start_valid,
    input  logic                        i_start_ready,
    output pack_t                       o_start,
    // pack start
    output logic                        o_pack_start,
    output logic                        o_pack_start_buffer
);

  localparam int unsigned CMD_DEPTH = 2 * PACK_SLOTS;
  localparam int unsigned CMD_COUNT_W = $clog2(CMD_DEPTH + 1);
  localparam int unsigned CLOSE_COUNT_W = $clog2(3);

  // what the fill needs of a block, in dispatch order
  typedef struct packed {
    logic [ZC_W-1:0]  zc;
    logic             bg2;
    logic [NCB_W-1:0] ncb;
    logic             buffer;
    pack_pos_t        pack;
  } load_cmd_t;

  localparam int unsigned LOAD_CMD_W = $bits(load_cmd_t);
  localparam int unsigned CLOSE_W = $bits(pack_close_t);

  // command queue
  load_cmd_t                       cmd_in;
  logic                            cmd_push;
  logic                            cmd_valid;
  load_cmd_t                       cmd_head;
  blk_t                            load_blk;
  logic                            cmd_pop;
  logic        [  CMD_COUNT_W-1:0] cmd_count;

  // closes in dispatch order
  logic                            close_valid;
  pack_close_t                     close_head;
  logic        [CLOSE_COUNT_W-1:0] close_count;

  // pack table, one pack per input buffer
  slot_cfg_t                       blk_cfg;
  logic                            blk_aborted;
  slot_cfg_t                       cfg_r               [2] [PACK_SLOTS];
  slot_mask_t                      used_r              [2];
  slot_mask_t                      aborted_r           [2];
  logic                            bg2_r               [2];
  pack_log_t                       slots_log_r         [2];
  pack_count_t                     loaded_r            [2];

  // decoder start
  pack_t                           start_pack;
  logic                            start_buffer;
  logic                            dec_start_valid;
  logic                            dec_accept;
  logic                            pack_start_r;
  logic                            pack_start_buffer_r;

  // command queue
  assign cmd_push = i_blk_valid && o_blk_ready;

  always_comb begin
    cmd_in.zc = i_blk.task_info.job.zc;
    cmd_in.bg2 = i_blk.task_info.job.bg2;
    cmd_in.ncb = i_blk.task_info.job.ncb;
    cmd_in.buffer = i_blk.buffer;
    cmd_in.pack = i_blk.pack;
  end

  bt_fifo #(
      .WIDTH(LOAD_CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_blk_valid),
      .o_ready(o_blk_ready),
      .i_data (cmd_in),
      .o_valid(cmd_valid),
      .i_ready(cmd_pop),
      .o_data (cmd_head),
      .o_count(cmd_count)
  );

  always_comb begin
    load_blk = '0;
    load_blk.task_info.job.zc = cmd_head.zc;
    load_blk.task_info.job.bg2 = cmd_head.bg2;
    load_blk.task_info.job.ncb = cmd_head.ncb;
    load_blk.buffer = cmd_head.buffer;
    load_blk.pack = cmd_head.pack;
  end

  assign o_load_valid = cmd_valid;
  assign o_load_blk = load_blk;
  assign cmd_pop = i_load_ready;

  // closes, at most one waiting per input buffer
  bt_fifo #(
      .WIDTH(CLOSE_W),
      .DEPTH(2)
  ) u_close (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_close_valid),
      .o_ready(o_close_ready),
      .i_data (i_close),
      .o_valid(close_valid),
      .i_ready(dec_accept),
      .o_data (close_head),
      .o_count(close_count)
  );

  // slot record of a dispatched block
  always_comb begin
    blk_cfg = '0;
    blk_cfg.job = i_blk.task_info.job.job;
    blk_cfg.rob = i_blk.rob;
    blk_cfg.zc = i_blk.task_info.job.zc;
    blk_cfg.ils = i_blk.task_info.job.ils;
    blk_cfg.kb = i_blk.task_info.job.kb;
    blk_cfg.kp = i_blk.task_info.job.kp;
    if (i_blk.task_info.job.c > cb_t'(1)) begin
      blk_cfg.crc_kind = CRC_KIND_24B;
    end else if (i_blk.task_info.job.crc16) begin
      blk_cfg.crc_kind = CRC_KIND_16;
    end else begin
      blk_cfg.crc_kind = CRC_KIND_24A;
    end
    blk_cfg.iter_limit = i_blk.task_info.job.iter_limit;
    blk_cfg.et_en = i_blk.task_info.job.et_en;
    blk_cfg.adapt_en = i_blk.task_info.job.adapt_en;
    blk_cfg.norm = i_blk.task_info.job.norm;
  end

  // an abort already in the dispatch mask, or arriving with the block, marks it at once
  assign blk_aborted = i_abort_mask[i_blk.task_info.job.job] ||
      (i_abort_valid && i_abort_job == i_blk.task_info.job.job);

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_pack
    logic push_here;
    logic load_here;
    logic start_here;

    assign push_here  = cmd_push && i_blk.buffer == 1'(buffer);
    assign load_here  = cmd_valid && cmd_pop && cmd_head.buffer == 1'(buffer);
    assign start_here = dec_accept && start_buffer == 1'(buffer);

    always_ff @(posedge i_clk) begin
      if (push_here) begin
        cfg_r[buffer][i_blk.pack.lane_slot] <= blk_cfg;
        bg2_r[buffer] <= i_blk.task_info.job.bg2;
        slots_log_r[buffer] <= i_blk.pack.slots_log;
      end
    end

    // the table is emptied when the decoder takes the pack, which it keeps from then on
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        used_r[buffer]   <= '0;
        loaded_r[buffer] <= '0;
      end else if (start_here) begin
        used_r[buffer]   <= '0;
        loaded_r[buffer] <= '0;
      end else begin
        if (push_here) begin
          used_r[buffer][i_blk.pack.lane_slot] <= 1'b1;
        end
        if (load_here) begin
          loaded_r[buffer] <= loaded_r[buffer] + 1'b1;
        end
      end
    end

    for (genvar slot = 0; slot < PACK_SLOTS; slot++) begin : g_slot
      logic abort_here;
      assign abort_here = i_abort_valid && i_abort_job == cfg_r[buffer][slot].job;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          aborted_r[buffer][slot] <= 1'b0;
        end else if (start_here) begin
          aborted_r[buffer][slot] <= 1'b0;
        end else if (push_here && i_blk.pack.lane_slot == lane_slot_t'(slot)) begin
          aborted_r[buffer][slot] <= blk_aborted;
        end else if (used_r[buffer][slot] && abort_here) begin
          aborted_r[buffer][slot] <= 1'b1;
        end
      end
    end
  end

  // pack of the oldest close, offered once every block of it is loaded. an abort in the cycle
  // of the offer is merged in, because the decoder applies aborts only to packs it holds.
  assign start_buffer = close_head.buffer;
  assign dec_start_valid = close_valid && loaded_r[start_buffer] == close_head.count;
  assign dec_accept = dec_start_valid && i_start_ready;

  always_comb begin
    start_pack = '0;
    start_pack.buffer = start_buffer;
    start_pack.bg2 = bg2_r[start_buffer];
    start_pack.slots_log = slots_log_r[start_buffer];
    start_pack.used = used_r[start_buffer];
    for (int slot = 0; slot < PACK_SLOTS; slot++) begin
      if (used_r[start_buffer][slot]) begin
        start_pack.slot[slot] = cfg_r[start_buffer][slot];
        start_pack.slot[slot].aborted = aborted_r[start_buffer][slot] ||
            (i_abort_valid && i_abort_job == cfg_r[start_buffer][slot].job);
      end
    end
  end

  // registered, so that the dispatcher sees the start no earlier than the decoder's busy level
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pack_start_r <= 1'b0;
      pack_start_buffer_r <= 1'b0;
    end else begin
      pack_start_r <= dec_accept;
      if (dec_accept) begin
        pack_start_buffer_r <= start_buffer;
      end
    end
  end

  assign o_pack_start = pack_start_r;
  assign o_pack_start_buffer = pack_start_buffer_r;

  assign o_start_valid = dec_start_valid;
  assign o_start = start_pack;

`ifndef SYNTHESIS
  // pack fields that an abort cannot change
  pack_t      start_fixed;
  slot_mask_t start_aborted;
  slot_mask_t start_rob_mismatch;

  always_comb begin
    start_fixed = start_pack;
    for (int slot = 0; slot < PACK_SLOTS; slot++) begin
      start_fixed.slot[slot].aborted = 1'b0;
      start_aborted[slot] = start_pack.slot[slot].aborted;
      start_rob_mismatch[slot] = start_pack.slot[slot].rob != close_head.rob;
    end
  end

  block_for_this_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_push |-> i_blk.core == core_t'(CORE_ID))
  else $error("block for core %0d pushed to core %0d", i_blk.core, CORE_ID);

  close_for_this_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_close_valid && o_close_ready |-> i_close.core == core_t'(CORE_ID))
  else $error("close for core %0d sent to core %0d", i_close.core, CORE_ID);

  close_count_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_close_valid && o_close_ready |-> i_close.count != '0 &&
      i_close.count <= pack_count_t'(PACK_SLOTS))
  else $error("close of a pack of %0d blocks", i_close.count);

  lane_slot_free_at_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_push |-> !used_r[i_blk.buffer][i_blk.pack.lane_slot])
  else
    $error(
        "block dispatched into buffer %0d lane slot %0d, which holds a block",
        i_blk.buffer,
        i_blk.pack.lane_slot
    );

  lane_slot_in_pack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_push |-> 32'(i_blk.pack.lane_slot) < (32'd1 << i_blk.pack.slots_log))
  else
    $error("lane slot %0d in a pack of %0d slots", i_blk.pack.lane_slot, 1 << i_blk.pack.slots_log);

  block_joins_its_pack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_push && used_r[i_blk.buffer] != '0 |->
      i_blk.task_info.job.bg2 == bg2_r[i_blk.buffer] &&
      i_blk.pack.slots_log == slots_log_r[i_blk.buffer] && !i_blk.pack.first)
  else $error("block joins the pack of buffer %0d with another graph or slot count", i_blk.buffer);

  pack_opens_in_slot_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_push && used_r[i_blk.buffer] == '0 |->
      i_blk.pack.lane_slot == '0 && (i_blk.pack.first || i_blk.pack.slots_log == '0))
  else $error("pack on buffer %0d opened by lane slot %0d", i_blk.buffer, i_blk.pack.lane_slot);

  no_dispatch_into_starting_pack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_push && dec_accept |-> i_blk.buffer != start_buffer)
  else $error("block dispatched into the buffer whose pack the decoder takes");

  loaded_within_dispatched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      used_r[0]
  ) >= 32'(loaded_r[0]) && $countones(
      used_r[1]
  ) >= 32'(loaded_r[1]))
  else $error("more blocks loaded than dispatched into a buffer");

  start_has_every_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_accept |-> $countones(
      used_r[start_buffer]
  ) == 32'(close_head.count))
  else
    $error(
        "pack started with %0d blocks, closed with %0d",
        $countones(
            used_r[start_buffer]
        ),
        close_head.count
    );

  // every block of a pack shares the pack's reorder slot
  start_reorder_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_accept |-> close_head.core == core_t'(CORE_ID) && (start_rob_mismatch & start_pack.used) == '0)
  else $error("pack of reorder slot %0d holds a block of another slot", close_head.rob);

  queue_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      used_r[0]
  ) + $countones(
      used_r[1]
  ) >= 32'(cmd_count))
  else $error("command queue holds a block that has no lane slot");

  close_queue_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(close_count) <= 32'd2)
  else $error("more closes waiting than input buffers");

  blk_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_valid && !o_blk_ready |=> i_blk_valid && $stable(
      i_blk
  ))
  else $error("dispatched block changed while stalled");

  close_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_close_valid && !o_close_ready |=> i_close_valid && $stable(
      i_close
  ))
  else $error("close changed while stalled");

  // an offered pack stays, and only its abort bits may rise
  start_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_start_valid && !i_start_ready |=> dec_start_valid && $stable(
      start_fixed
  ))
  else $error("decoder start withdrawn or changed while waiting");

  start_abort_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_start_valid && !i_start_ready |=> (start_aborted & $past(
      start_aborted
  )) == $past(
      start_aborted
  ))
  else $error("abort of an offered pack withdrawn");

`endif

endmodule
`default_nettype wire
