`default_nettype none
package bt_enc_out_pkg;

  import bt_pkg::*;

  // packer sizes
  localparam int unsigned PACK_IN_W = 64;
  localparam int unsigned PACK_OUT_W = SYS_DATA_W;
  localparam int unsigned HDR_ALIGN_W = $clog2(SYS_STRB_W);

  // the word being packed and where it goes
  typedef struct packed {
    addr_t   addr;
    job_id_t job;
    ring_t   ring;
  } word_tag_t;

  // a job whose data are all sent, waiting for its header
  typedef struct packed {
    job_id_t job;
    addr_t status_addr;
    logic [TAG_W-1:0] tag;
    ring_t ring;
    logic [RIDX_W-1:0] ring_index;
    cb_t c;
    logic desc_err;
    logic bus_err;
    logic has_data;
  } enc_job_rec_t;

  // a header in flight, waiting for its response
  typedef struct packed {
    ring_t ring;
    logic [RIDX_W-1:0] ring_index;
    job_id_t job;
    logic error;
  } hdr_wait_t;

endpackage
`default_nettype wire
