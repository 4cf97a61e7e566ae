`default_nettype none
module tb_cover_disp
  import bt_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 open_go,
    input pack_log_t            new_log,
    input logic                 join_go,
    input logic                 join_full,
    input logic                 close_open,
    input logic                 task_valid,
    input logic                 same_kind,
    input logic                 short_path,
    input logic                 region_hit,
    input logic [NUM_CORES-1:0] core_free,
    input logic [NUM_CORES-1:0] own_core,
    input logic                 own_busy
);

  typedef enum logic [2:0] {
    CLOSE_FULL,
    CLOSE_NO_JOIN,
    CLOSE_SHORT,
    CLOSE_REGION,
    CLOSE_OTHER_CORE,
    CLOSE_OWN_CORE
  } close_reason_e;

  covergroup cg_pack_open with function sample (pack_log_t slots_log);
    cp_slots: coverpoint slots_log {bins s1 = {0}; bins s2 = {1}; bins s4 = {2}; bins s8 = {3};}
  endgroup

  covergroup cg_pack_close with function sample (close_reason_e reason);
    cp_reason: coverpoint reason {
      bins full = {CLOSE_FULL};
      bins no_join = {CLOSE_NO_JOIN};
      bins short_path = {CLOSE_SHORT};
      bins region = {CLOSE_REGION};
      bins other_core = {CLOSE_OTHER_CORE};
      bins own_core = {CLOSE_OWN_CORE};
    }
  endgroup

  cg_pack_open open_cover = new;
  cg_pack_close close_cover = new;

  // a close can have several reasons at once, and each is counted
  always @(posedge clk) begin
    if (rst_n) begin
      if (open_go) open_cover.sample(new_log);
      if (join_go && join_full) close_cover.sample(CLOSE_FULL);
      if (close_open && task_valid && !same_kind && !short_path) close_cover.sample(CLOSE_NO_JOIN);
      if (close_open && task_valid && short_path) close_cover.sample(CLOSE_SHORT);
      if (close_open && region_hit) close_cover.sample(CLOSE_REGION);
      if (close_open && |(core_free & ~own_core)) close_cover.sample(CLOSE_OTHER_CORE);
      if (close_open && !own_busy) close_cover.sample(CLOSE_OWN_CORE);
    end
  end

endmodule

bind bt_disp tb_cover_disp u_cover (
    .clk(i_clk),
    .rst_n(i_rst_n),
    .open_go(open_go),
    .new_log(new_log),
    .join_go(join_go),
    .join_full(join_full),
    .close_open(close_open),
    .task_valid(i_task_valid),
    .same_kind(same_kind),
    .short_path(short_path),
    .region_hit(region_hit),
    .core_free(core_free),
    .own_core(own_core),
    .own_busy(i_core_busy[pack_core_r] || waiting[pack_core_r])
);
`default_nettype wire
