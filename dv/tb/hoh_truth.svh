class hoh_truth_cell;
  int carrier;
  int unsigned cell_id;
  bit extended_cp;
  bit tdd;
  int unsigned tdd_config;
  longint unsigned first_index;
  real first_frac;
  real freq_offset;
  real power_db;
  real snr_re_db;
  bit serving;
endclass

// truth.txt, flattened by truth_table.py from the generator's truth.json
class hoh_truth;
  hoh_bw_e bw[2];
  longint unsigned start_index[2];
  longint unsigned length[2];
  int carriers = 0;
  hoh_truth_cell cells[$];

  function bit load(string path);
    int handle;
    string kind;
    int c;
    int fields;
    int unsigned code;
    int flag;
    real snr;
    hoh_truth_cell planted;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      hoh_tb_log::fail("truth", $sformatf("cannot open %s", path));
      return 1'b0;
    end
    while (!$feof(handle)) begin
      if ($fscanf(handle, "%s", kind) != 1) break;
      if (kind == "carrier") begin
        longint unsigned start;
        longint unsigned samples;
        fields = $fscanf(handle, "%d %d %d %d %d %f\n", c, code, start, samples, flag, snr);
        if (c < 0 || c > 1) break;
        bw[c] = hoh_bw_e'(code);
        start_index[c] = start;
        length[c] = samples;
        if (c + 1 > carriers) carriers = c + 1;
        if (fields != 6) break;
      end else if (kind == "cell") begin
        int extended_cp;
        int tdd;
        int serving;
        planted = new();
        fields = $fscanf(handle, "%d %d %d %d %d %d %f %f %f %f %d\n", planted.carrier, planted.cell_id, extended_cp,
                         tdd, planted.tdd_config, planted.first_index, planted.first_frac, planted.freq_offset, planted.power_db,
                         planted.snr_re_db, serving);
        planted.extended_cp = extended_cp != 0;
        planted.tdd = tdd != 0;
        planted.serving = serving != 0;
        cells.push_back(planted);
        if (fields != 11) break;
      end else begin
        hoh_tb_log::fail("truth", $sformatf("%s: unknown line kind %s", path, kind));
        $fclose(handle);
        return 1'b0;
      end
    end
    $fclose(handle);
    return hoh_tb_log::check(carriers > 0, "truth", $sformatf("%s holds no carrier", path));
  endfunction

  function hoh_truth_cell find(int carrier, int unsigned cell_id);
    foreach (cells[n]) if (cells[n].carrier == carrier && cells[n].cell_id == cell_id) return cells[n];
    return null;
  endfunction
endclass
