`default_nettype none
package bt_ingest_pkg;

  import bt_pkg::*;

  // the decoder's receive buffer, in system beats
  localparam int unsigned DEFAULT_BUF_BEATS = 512;
  localparam int unsigned MAX_BURSTS = 16;
  localparam int unsigned BURSTS_W = $clog2(MAX_BURSTS + 1);

  // blocks between the read issuer and the output stream
  localparam int unsigned BLOCK_QUEUE = 16;

  localparam int unsigned BYTE_W = $clog2(SYS_DATA_W / 8);
  localparam int unsigned BEAT_ADDR_W = ADDR_W - BYTE_W;
  localparam int unsigned NBEATS_W = E_W - BYTE_W + 1;
  localparam int unsigned LEN_W = $clog2(SOFT_BURST_BEATS + 1);
  localparam int unsigned COUNT_W = $clog2(LLR_PER_BEAT + 1);

  // one block as the output stream sees it
  typedef struct packed {
    logic [BYTE_W-1:0] offset;
    logic [E_W-1:0] e;
    logic [NBEATS_W-1:0] beats;
    logic flush;
  } block_info_t;

endpackage
`default_nettype wire
