// a ring record with the cycles of the burst that carried it
class hoh_record;
  hoh_record_t fields;
  int burst = -1;
  longint aw_first_cycle = -1;
  longint b_cycle = -1;

  static function hoh_record decode(logic [63:0] words[8]);
    hoh_record record;
    record = new();
    record.fields = {words[7], words[6], words[5], words[4], words[3], words[2], words[1], words[0]};
    return record;
  endfunction

  function logic [63:0] word(int n);
    logic [RECORD_W-1:0] flat;
    flat = fields;
    return flat[64*n+:64];
  endfunction

  function bit flag(int unsigned bit_number);
    return fields.w0.flags[bit_number];
  endfunction

  // frame start with its fraction, in 1/256 sample
  function longint timing_q8();
    return (longint'(fields.w1.frame_start) << 8) + longint'(fields.w1.frame_frac);
  endfunction

  function string key();
    return $sformatf("%0d/%0d/%0d", fields.w0.carrier, fields.w0.cell_id, fields.w7.last_index);
  endfunction

  function string describe();
    return $sformatf({"seq %0d cell %0d (carrier %0d entry %0d) slot %0d lock %0d flags 0x%02x bw %0d ",
                      "frame %0d+%0d/256 freq %0d sinr %0d last %0d"},
                     fields.w0.seq_number, fields.w0.cell_id, fields.w0.carrier, fields.w0.entry,
                     fields.w0.slot, fields.w0.lock, fields.w0.flags, fields.w0.bw, fields.w1.frame_start,
                     fields.w1.frame_frac, $signed(fields.w4.freq_offset), $signed(fields.w5.sinr),
                     fields.w7.last_index);
  endfunction

  // every reserved bit of the layout is zero
  function bit reserved_clear();
    return fields.w0.reserved0 == 0 && fields.w0.reserved1 == 0 && fields.w0.reserved_slot == 0
        && fields.w0.reserved_cell == 0 && fields.w0.flags[7] == 0 && fields.w1.reserved == 0
        && fields.w2.reserved == 0 && fields.w3.reserved == 0 && fields.w6.reserved == 0
        && fields.w7.reserved == 0;
  endfunction
endclass

// the model's records, eight 64-bit hex words each, word 0 first
class hoh_expected_records;
  hoh_record by_key[string];
  int loaded = 0;

  function bit load(string path);
    int handle;
    logic [63:0] words[8];
    hoh_record record;
    int n;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      hoh_tb_log::fail("expected_records", $sformatf("cannot open %s", path));
      return 1'b0;
    end
    n = 0;
    while (!$feof(handle)) begin
      if ($fscanf(handle, "%h\n", words[n]) != 1) break;
      n++;
      if (n == 8) begin
        record = hoh_record::decode(words);
        by_key[record.key()] = record;
        loaded++;
        n = 0;
      end
    end
    $fclose(handle);
    if (n != 0) hoh_tb_log::fail("expected_records", $sformatf("%s ends inside a record", path));
    return n == 0;
  endfunction

  // earliest record of a cell by last_index, or its earliest with TIMING_VALID
  function hoh_record first(int c, int unsigned cell_id, bit measured = 1'b0);
    hoh_record earliest;
    earliest = null;
    foreach (by_key[key]) begin
      hoh_record candidate;
      candidate = by_key[key];
      if (candidate.fields.w0.carrier != c || candidate.fields.w0.cell_id != cell_id) continue;
      if (measured && !candidate.flag(REC_FLAG_TIMING_VALID)) continue;
      if (earliest == null
          || ((candidate.fields.w7.last_index - earliest.fields.w7.last_index) & INDEX_MASK) >= (64'd1 << (INDEX_W - 1)))
        earliest = candidate;
    end
    return earliest;
  endfunction
endclass
