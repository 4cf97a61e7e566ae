`default_nettype none
module bt_csr_count
  import bt_pkg::*;
#(
    parameter int unsigned CORES = NUM_CORES,
    // the decoder counts packs in a fourth word, the encoder has none
    parameter bit          PACKS = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_clear,
    input logic [CORES-1:0] i_busy,
    input logic [CORES-1:0] i_iter_pulse,
    input logic [CORES-1:0] i_block_pulse,
    // left open by a unit without packs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [CORES-1:0] i_pack_pulse,
    /* verilator lint_on UNUSEDSIGNAL */

    input  core_t        i_core,
    input  logic  [ 1:0] i_reg,
    output logic  [31:0] o_rdata
);

  // Unpacked, because Verilator 5.052 crashes on a one-core packed array built with
  // --x-assign unique.
  logic [31:0] busy_r[CORES];
  logic [31:0] iter_r[CORES];
  logic [31:0] block_r[CORES];
  logic [31:0] pack_count[CORES];
  logic clear_r;

  // The clear is registered to keep the APB decode off the counters. A counter then restarts
  // from the count of the cycle after the write, which is the value that an immediate clear
  // would have left, and no access can read it earlier.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) clear_r <= 1'b0;
    else clear_r <= i_clear;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int core = 0; core < CORES; core++) begin
        busy_r[core]  <= '0;
        iter_r[core]  <= '0;
        block_r[core] <= '0;
      end
    end else begin
      for (int core = 0; core < CORES; core++) begin
        if (clear_r) begin
          busy_r[core]  <= 32'(i_busy[core]);
          iter_r[core]  <= 32'(i_iter_pulse[core]);
          block_r[core] <= 32'(i_block_pulse[core]);
        end else begin
          if (i_busy[core]) busy_r[core] <= busy_r[core] + 1'b1;
          if (i_iter_pulse[core]) iter_r[core] <= iter_r[core] + 1'b1;
          if (i_block_pulse[core]) block_r[core] <= block_r[core] + 1'b1;
        end
      end
    end
  end

  // packs started
  if (PACKS) begin : g_packs
    logic [31:0] pack_r[CORES];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int core = 0; core < CORES; core++) pack_r[core] <= '0;
      end else begin
        for (int core = 0; core < CORES; core++) begin
          if (clear_r) pack_r[core] <= 32'(i_pack_pulse[core]);
          else if (i_pack_pulse[core]) pack_r[core] <= pack_r[core] + 1'b1;
        end
      end
    end

    always_comb begin
      for (int core = 0; core < CORES; core++) pack_count[core] = pack_r[core];
    end
  end else begin : g_no_packs
    always_comb begin
      for (int core = 0; core < CORES; core++) pack_count[core] = '0;
    end
  end

  // Read data are taken in the setup phase, which can fall in the cycle of clear_r. The
  // counters read 0 then, as they would after an immediate clear.
  always_comb begin
    o_rdata = '0;
    for (int core = 0; core < CORES; core++) begin
      if (32'(i_core) == core) begin
        case (i_reg)
          2'd0: o_rdata = busy_r[core];
          2'd1: o_rdata = iter_r[core];
          2'd2: o_rdata = block_r[core];
          default: o_rdata = pack_count[core];
        endcase
      end
    end
    if (clear_r) o_rdata = '0;
  end

`ifndef SYNTHESIS
  a_clear_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> !i_clear);
`endif

endmodule
`default_nettype wire
