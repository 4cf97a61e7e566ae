`default_nettype none
module bt_jobq_sched
  import bt_pkg::*;
  import bt_jobq_pkg::*;
#(
    parameter  int unsigned JOB_COUNT = JOB_SLOTS,
    localparam int unsigned ID_W      = $clog2(JOB_COUNT)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [STAMP_W-1:0] i_age_limit,

    // parsed jobs
    input  logic    i_enq_valid,
    output logic    o_enq_ready,
    input  queued_t i_enq,

    // the emitter is idle and takes the next job in the cycle it is offered
    input  logic    i_pick_ready,
    output logic    o_pick_valid,
    output queued_t o_pick
);

  localparam int unsigned QUEUES = NUM_RINGS;
  localparam int unsigned COUNT_W = $clog2(JOB_COUNT + 1);
  localparam int unsigned HALF_W = STAMP_W / 2;

  typedef enum logic [2:0] {
    IDLE,
    AGE,
    COMPARE,
    PICK,
    DELIVER
  } state_e;

  typedef logic [ID_W-1:0] id_t;

  state_e                            state_r;
  state_e                            state_nxt;
  // cycle count, and the count of the next cycle for the waits
  logic   [STAMP_W-1:0]              now_r;
  logic   [STAMP_W-1:0]              next_r;
  logic   [STAMP_W-1:0]              stamp_r        [JOB_COUNT];

  logic   [ QUEUES-1:0]              queue_in_ready;
  logic   [ QUEUES-1:0]              queue_push;
  logic   [ QUEUES-1:0]              queue_valid;
  logic   [ QUEUES-1:0]              queue_pop;
  id_t    [ QUEUES-1:0]              queue_head;
  logic   [ QUEUES-1:0][COUNT_W-1:0] queue_count;

  ring_t                             enq_ring;
  id_t                               enq_job;

  // snapshot of the heads and their waits
  logic   [ QUEUES-1:0]              present_r;
  id_t    [ QUEUES-1:0]              head_r;
  logic   [ QUEUES-1:0][STAMP_W-1:0] head_stamp;
  logic   [ QUEUES-1:0][ HALF_W-1:0] wait_low_r;
  logic   [ QUEUES-1:0]              wait_borrow_r;
  logic   [ QUEUES-1:0][ HALF_W-1:0] wait_high_r;
  logic   [ QUEUES-1:0][ HALF_W-1:0] wait_high_less_r;
  logic   [ QUEUES-1:0][STAMP_W-1:0] wait_r;
  logic   [ QUEUES-1:0]              aged_r;
  logic   [ QUEUES-1:0][ QUEUES-1:0] older_r;
  logic   [ QUEUES-1:0]              below_top;
  logic   [ QUEUES-1:0]              candidate;
  logic   [ QUEUES-1:0]              oldest;
  ring_t                             choice;
  ring_t                             choice_r;
  logic                              any_aged;

  logic                              any_queued;

  assign enq_ring = i_enq.job.ring;
  assign enq_job = id_t'(i_enq.job.job);
  assign o_enq_ready = queue_in_ready[enq_ring];
  assign any_queued = (queue_valid != '0);

  // one queue per ring
  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_queue
    assign queue_push[queue] = i_enq_valid && (enq_ring == ring_t'(queue));
    assign queue_pop[queue]  = (state_r == PICK) && (choice == ring_t'(queue));

    bt_fifo #(
        .WIDTH(ID_W),
        .DEPTH(JOB_COUNT)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(queue_push[queue]),
        .o_ready(queue_in_ready[queue]),
        .i_data (enq_job),
        .o_valid(queue_valid[queue]),
        .i_ready(queue_pop[queue]),
        .o_data (queue_head[queue]),
        .o_count(queue_count[queue])
    );
  end

  // parsed jobs by identifier
  bt_ram_1r1w #(
      .WIDTH($bits(queued_t)),
      .DEPTH(JOB_COUNT)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_we   (i_enq_valid && o_enq_ready),
      .i_waddr(enq_job),
      .i_wdata(i_enq),
      .i_re   (state_r == PICK),
      .i_raddr(head_r[choice]),
      .o_rdata(o_pick)
  );

  // selection: the highest queue, unless a lower head has waited past the limit
  always_comb begin
    for (int queue = 0; queue < QUEUES; queue++) begin
      below_top[queue] = 1'b0;
      for (int higher = queue + 1; higher < QUEUES; higher++) begin
        if (present_r[higher]) begin
          below_top[queue] = 1'b1;
        end
      end
    end
    candidate = aged_r & below_top & present_r;
    any_aged  = (candidate != '0);

    // oldest aged head; entry times are distinct because one job is queued per cycle
    for (int queue = 0; queue < QUEUES; queue++) begin
      oldest[queue] = candidate[queue];
      for (int other = 0; other < QUEUES; other++) begin
        if (other != queue && candidate[other] && !older_r[queue][other]) begin
          oldest[queue] = 1'b0;
        end
      end
    end

    choice = '0;
    for (int queue = 0; queue < QUEUES; queue++) begin
      if (any_aged ? oldest[queue] : present_r[queue]) begin
        choice = ring_t'(queue);
      end
    end
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      IDLE: begin
        if (i_pick_ready && any_queued) begin
          state_nxt = AGE;
        end
      end
      AGE: state_nxt = COMPARE;
      COMPARE: state_nxt = PICK;
      PICK: state_nxt = DELIVER;
      DELIVER: state_nxt = IDLE;
      default: state_nxt = IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
      now_r <= '0;
      next_r <= STAMP_W'(1'b1);
    end else begin
      state_r <= state_nxt;
      now_r <= now_r + 1'b1;
      next_r <= next_r + 1'b1;
    end
  end

  // snapshot and decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_r <= '0;
      head_r <= '0;
      aged_r <= '0;
      older_r <= '0;
      choice_r <= '0;
    end else begin
      if (state_r == IDLE) begin
        present_r <= queue_valid;
        head_r <= queue_head;
      end
      if (state_r == COMPARE) begin
        for (int queue = 0; queue < QUEUES; queue++) begin
          aged_r[queue] <= wait_r[queue] > i_age_limit;
          for (int other = 0; other < QUEUES; other++) begin
            older_r[queue][other] <= wait_r[queue] > wait_r[other];
          end
        end
      end
      if (state_r == PICK) begin
        choice_r <= choice;
      end
    end
  end

  // The wait of each head is counted to the AGE cycle, whose count next_r holds during the
  // snapshot. A 32-bit subtraction behind the stamp read does not fit one cycle with margin, so
  // the snapshot takes both halves of it, the upper half for either borrow, and AGE picks
  // the upper half by the borrow of the lower.
  always_comb begin
    for (int queue = 0; queue < QUEUES; queue++) begin
      head_stamp[queue] = stamp_r[queue_head[queue]];
    end
  end

  // The entry times and waits are data without reset. A stamp is written when its job is
  // queued and read only for a queue head (head_stamped), and the waits are formed from the
  // snapshot before they are compared.
  always_ff @(posedge i_clk) begin
    if (i_enq_valid && o_enq_ready) begin
      stamp_r[enq_job] <= now_r;
    end
    if (state_r == IDLE) begin
      for (int queue = 0; queue < QUEUES; queue++) begin
        {wait_borrow_r[queue], wait_low_r[queue]} <= {1'b0, next_r[HALF_W-1:0]}
            - {1'b0, head_stamp[queue][HALF_W-1:0]};
        wait_high_r[queue] <= next_r[STAMP_W-1:HALF_W] - head_stamp[queue][STAMP_W-1:HALF_W];
        wait_high_less_r[queue] <= next_r[STAMP_W-1:HALF_W] + ~head_stamp[queue][STAMP_W-1:HALF_W];
      end
    end
    if (state_r == AGE) begin
      for (int queue = 0; queue < QUEUES; queue++) begin
        wait_r[queue] <= {wait_borrow_r[queue] ? wait_high_less_r[queue] : wait_high_r[queue],
                          wait_low_r[queue]};
      end
    end
  end

  assign o_pick_valid = (state_r == DELIVER);

`ifndef SYNTHESIS
  logic [JOB_COUNT-1:0] queued_r;
  logic [  COUNT_W+1:0] queued_total;
  always_comb begin
    queued_total = '0;
    for (int queue = 0; queue < QUEUES; queue++) begin
      queued_total = queued_total + (COUNT_W + 2)'(queue_count[queue]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
    end else begin
      if (i_enq_valid && o_enq_ready) begin
        queued_r[enq_job] <= 1'b1;
      end
      if (state_r == PICK) begin
        queued_r[head_r[choice]] <= 1'b0;
      end
    end
  end

  enqueue_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid |-> 32'(i_enq.job.job) < JOB_COUNT)
  else $error("job %0d beyond the queue's count", i_enq.job.job);

  enqueue_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enq_valid |-> o_enq_ready)
  else $error("job queue %0d full", enq_ring);

  enqueue_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enq_valid |-> !queued_r[enq_job])
  else $error("job %0d queued twice", enq_job);

  pick_from_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == PICK |-> present_r[choice] && queue_valid[choice] && queue_head[choice] == head_r[choice])
  else $error("scheduler picked an empty queue");

  delivered_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pick_valid |-> i_pick_ready)
  else $error("emitter busy when a job was delivered");

  delivered_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pick_valid |-> o_pick.job.job == job_id_t'(head_r[choice_r]) && o_pick.job.ring == choice_r)
  else $error("job store returned the wrong job");

  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_head_check
    head_stamped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queue_valid[queue] |-> queued_r[queue_head[queue]])
    else $error("queue %0d head was never stamped", queue);
  end

  total_in_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_total <= (COUNT_W + 2)'(JOB_COUNT))
  else $error("more jobs queued than job identifiers");
`endif

endmodule
`default_nettype wire
