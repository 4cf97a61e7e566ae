`default_nettype none
package bt_dsched_pkg;

  import bt_pkg::LANES;
  import bt_pkg::PACK_W;
  import bt_pkg::pack_log_t;
  import bt_dec_pkg::slot_shift_t;

  // a shift of a pack of 2^l slots is below its slot width, so it needs log2(LANES >> l) bits
  function automatic int unsigned field_width(input int unsigned slots_log);
    return $clog2(LANES >> slots_log);
  endfunction

  function automatic int unsigned table_width();
    int unsigned widest;
    widest = 0;
    for (int unsigned slots_log = 0; slots_log <= PACK_W; slots_log++) begin
      if ((1 << slots_log) * field_width(slots_log) > widest) begin
        widest = (1 << slots_log) * field_width(slots_log);
      end
    end
    return widest;
  endfunction

  // shift-table word: the shifts of one circulant for the slots of a pack, packed by S
  localparam int unsigned TABLE_W = table_width();

  typedef logic [TABLE_W-1:0] table_word_t;

  function automatic table_word_t pack_shifts(input slot_shift_t shifts,
                                              input pack_log_t slots_log);
    table_word_t word;
    word = '0;
    for (int unsigned layout = 0; layout <= PACK_W; layout++) begin
      if (slots_log == pack_log_t'(layout)) begin
        for (int unsigned slot = 0; slot < (1 << layout); slot++) begin
          for (int unsigned bit_index = 0; bit_index < field_width(layout); bit_index++) begin
            word[slot*field_width(layout)+bit_index] = shifts[slot][bit_index];
          end
        end
      end
    end
    return word;
  endfunction

  function automatic slot_shift_t unpack_shifts(input table_word_t word,
                                                input pack_log_t slots_log);
    slot_shift_t shifts;
    shifts = '0;
    for (int unsigned layout = 0; layout <= PACK_W; layout++) begin
      if (slots_log == pack_log_t'(layout)) begin
        for (int unsigned slot = 0; slot < (1 << layout); slot++) begin
          for (int unsigned bit_index = 0; bit_index < field_width(layout); bit_index++) begin
            shifts[slot][bit_index] = word[slot*field_width(layout)+bit_index];
          end
        end
      end
    end
    return shifts;
  endfunction

endpackage
`default_nettype wire
