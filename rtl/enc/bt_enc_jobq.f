rtl/jobq/bt_jobq_fetch.sv
rtl/jobq/bt_jobq_ids.sv
rtl/jobq/bt_jobq_parse.sv
rtl/jobq/bt_jobq_segment.sv
rtl/jobq/bt_jobq_sched.sv
rtl/enc/bt_enc_jobq_emit.sv
rtl/enc/bt_enc_jobq.sv
