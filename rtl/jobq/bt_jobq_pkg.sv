`default_nettype none
package bt_jobq_pkg;

  import bt_pkg::*;

  // descriptor read slots, each two beats
  localparam int unsigned READ_W = $clog2(DESC_READS);

  // job waits are measured modulo 2^32 cycles
  localparam int unsigned STAMP_W = 32;

  // shared divider, sized for the prescreened operands
  localparam int unsigned DIVIDEND_W = 26;
  localparam int unsigned DIVISOR_W = 15;

  // lifting sizes of TS 38.212 table 5.3.2-1 in ascending order
  localparam int unsigned LIFT_COUNT = 51;
  localparam int unsigned LIFT_SHIFT_W = 3;

  typedef logic [ZC_W-1:0] lift_size_t;
  typedef logic [ILS_W-1:0] lift_set_t;
  typedef logic [LIFT_SHIFT_W-1:0] lift_shift_t;

  localparam lift_size_t LIFT_SIZE[LIFT_COUNT] = '{
      9'd2,
      9'd3,
      9'd4,
      9'd5,
      9'd6,
      9'd7,
      9'd8,
      9'd9,
      9'd10,
      9'd11,
      9'd12,
      9'd13,
      9'd14,
      9'd15,
      9'd16,
      9'd18,
      9'd20,
      9'd22,
      9'd24,
      9'd26,
      9'd28,
      9'd30,
      9'd32,
      9'd36,
      9'd40,
      9'd44,
      9'd48,
      9'd52,
      9'd56,
      9'd60,
      9'd64,
      9'd72,
      9'd80,
      9'd88,
      9'd96,
      9'd104,
      9'd112,
      9'd120,
      9'd128,
      9'd144,
      9'd160,
      9'd176,
      9'd192,
      9'd208,
      9'd224,
      9'd240,
      9'd256,
      9'd288,
      9'd320,
      9'd352,
      9'd384
  };

  // set index iLS and the power of two in Zc = base(iLS) << shift
  localparam lift_set_t LIFT_SET[LIFT_COUNT] = '{
      3'd0,
      3'd1,
      3'd0,
      3'd2,
      3'd1,
      3'd3,
      3'd0,
      3'd4,
      3'd2,
      3'd5,
      3'd1,
      3'd6,
      3'd3,
      3'd7,
      3'd0,
      3'd4,
      3'd2,
      3'd5,
      3'd1,
      3'd6,
      3'd3,
      3'd7,
      3'd0,
      3'd4,
      3'd2,
      3'd5,
      3'd1,
      3'd6,
      3'd3,
      3'd7,
      3'd0,
      3'd4,
      3'd2,
      3'd5,
      3'd1,
      3'd6,
      3'd3,
      3'd7,
      3'd0,
      3'd4,
      3'd2,
      3'd5,
      3'd1,
      3'd6,
      3'd3,
      3'd7,
      3'd0,
      3'd4,
      3'd2,
      3'd5,
      3'd1
  };

  localparam lift_shift_t LIFT_SHIFT[LIFT_COUNT] = '{
      3'd0,
      3'd0,
      3'd1,
      3'd0,
      3'd1,
      3'd0,
      3'd2,
      3'd0,
      3'd1,
      3'd0,
      3'd2,
      3'd0,
      3'd1,
      3'd0,
      3'd3,
      3'd1,
      3'd2,
      3'd1,
      3'd3,
      3'd1,
      3'd2,
      3'd1,
      3'd4,
      3'd2,
      3'd3,
      3'd2,
      3'd4,
      3'd2,
      3'd3,
      3'd2,
      3'd5,
      3'd3,
      3'd4,
      3'd3,
      3'd5,
      3'd3,
      3'd4,
      3'd3,
      3'd6,
      3'd4,
      3'd5,
      3'd4,
      3'd6,
      3'd4,
      3'd5,
      3'd4,
      3'd7,
      3'd5,
      3'd6,
      3'd5,
      3'd7
  };

  // odd part of the sizes of each set, set 0 taken as 2
  localparam int unsigned LIFT_BASE[8] = '{2, 3, 5, 7, 9, 11, 13, 15};

  // a fetched descriptor on its way to the parser
  typedef struct packed {
    desc_t desc;
    ring_t ring;
    logic [RIDX_W-1:0] index;
    job_id_t job;
  } fetched_t;

  // segmentation inputs taken from the descriptor
  typedef struct packed {
    logic bg2;
    logic [G_W-1:0] g;
    logic [QM_W-1:0] qm;
    logic [NL_W-1:0] layers;
    logic [1:0] rv;
    logic [31:0] tbs_lbrm;
  } seg_in_t;

  // a parsed job as the queues keep it; e_hi is the larger block length
  typedef struct packed {
    job_t job;
    logic [E_W-1:0] e_hi;
  } queued_t;

endpackage
`default_nettype wire
