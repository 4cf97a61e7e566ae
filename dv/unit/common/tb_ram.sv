`default_nettype none
module tb_ram #(
    localparam int unsigned CONFIGS   = 20,
    localparam int unsigned WIDTH_MAX = 5760,
    localparam int unsigned ADDR_MAX  = 10,
    localparam int unsigned SELECT_W  = $clog2(CONFIGS)
) (
    input  logic                 i_clk,
    input  logic [ SELECT_W-1:0] i_select,
    input  logic                 i_en,
    input  logic                 i_we,
    input  logic [ ADDR_MAX-1:0] i_addr,
    input  logic [ ADDR_MAX-1:0] i_waddr,
    input  logic [WIDTH_MAX-1:0] i_wdata,
    input  logic                 i_re,
    input  logic [ ADDR_MAX-1:0] i_raddr,
    output logic [WIDTH_MAX-1:0] o_rdata,
    output logic [         31:0] o_ports,
    output logic [         31:0] o_depth,
    output logic [         31:0] o_width
);

  // the design's instances first, then shapes that only these checks pick
  // verilog_format: off
  localparam int unsigned CONFIG_PORTS[CONFIGS] = '{
      1, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 1, 1, 1, 2, 1
  };
  localparam int unsigned CONFIG_DEPTH[CONFIGS] = '{
      66, 68, 46, 316, 38, 80, 44, 396, 512, 528, 64, 16, 256, 256, 512, 600, 300, 1000, 32, 200
  };
  localparam int unsigned CONFIG_WIDTH[CONFIGS] = '{
      3072, 3072, 5760, 384, 3456, 72, 384, 384, 256, 256, 289, 464, 183, 31, 513, 300, 40, 20, 138,
      100
  };
  // verilog_format: on

  logic [WIDTH_MAX-1:0] rdata[CONFIGS];

  for (genvar index = 0; index < CONFIGS; index++) begin : g_config
    localparam int unsigned DEPTH = CONFIG_DEPTH[index];
    localparam int unsigned WIDTH = CONFIG_WIDTH[index];
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    logic selected;
    logic [WIDTH-1:0] word;

    assign selected = i_select == SELECT_W'(index);

    if (CONFIG_PORTS[index] == 1) begin : g_one_port
      bt_ram_1rw #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (selected && i_en),
          .i_we   (i_we),
          .i_addr (i_addr[ADDR_W-1:0]),
          .i_wdata(i_wdata[WIDTH-1:0]),
          .o_rdata(word)
      );
    end else begin : g_two_port
      bt_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .i_clk  (i_clk),
          .i_we   (selected && i_we),
          .i_waddr(i_waddr[ADDR_W-1:0]),
          .i_wdata(i_wdata[WIDTH-1:0]),
          .i_re   (selected && i_re),
          .i_raddr(i_raddr[ADDR_W-1:0]),
          .o_rdata(word)
      );
    end

    always_comb begin
      rdata[index] = '0;
      rdata[index][WIDTH-1:0] = word;
    end
  end

  assign o_rdata = rdata[i_select];
  assign o_ports = CONFIG_PORTS[i_select];
  assign o_depth = CONFIG_DEPTH[i_select];
  assign o_width = CONFIG_WIDTH[i_select];

endmodule
`default_nettype wire
