// the model's four CIRs of one measured slot, every tap of each, tap 0 at the cell's timing
class hoh_snapshot_expected;
  int carrier;
  int unsigned cell_id;
  longint unsigned last_index;
  real first_path;
  int points;
  real re[4][$];
  real im[4][$];

  function int first_tap();
    return $floor(first_path) - 8;
  endfunction

  // the design may round a first path this close to a whole tap either way
  function bit near_whole_tap();
    real fraction;
    fraction = first_path - $floor(first_path);
    return fraction < 0.1 || fraction > 0.9;
  endfunction
endclass

// snapshots_c<c>.txt of the model: a header line per slot, then one line of re, im pairs per CIR
class hoh_expected_snapshots;
  hoh_snapshot_expected by_key[string];
  int loaded = 0;

  function bit load(string path);
    int handle;
    string kind;
    hoh_snapshot_expected slot;
    real value;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      hoh_tb_log::fail("expected_snapshots", $sformatf("cannot open %s", path));
      return 1'b0;
    end
    while (!$feof(handle)) begin
      if ($fscanf(handle, "%s", kind) != 1) break;
      if (kind != "snapshot") begin
        hoh_tb_log::fail("expected_snapshots", $sformatf("%s: unexpected word %s", path, kind));
        break;
      end
      slot = new();
      if ($fscanf(handle, "%d %d %d %f %d", slot.carrier, slot.cell_id, slot.last_index, slot.first_path,
                  slot.points) != 5) begin
        hoh_tb_log::fail("expected_snapshots", $sformatf("%s: short header", path));
        break;
      end
      for (int q = 0; q < 4; q++)
        for (int t = 0; t < slot.points; t++) begin
          if ($fscanf(handle, "%f", value) != 1) break;
          slot.re[q].push_back(value);
          if ($fscanf(handle, "%f", value) != 1) break;
          slot.im[q].push_back(value);
        end
      if (slot.re[3].size() != slot.points || slot.im[3].size() != slot.points) begin
        hoh_tb_log::fail("expected_snapshots", $sformatf("%s: short tap line", path));
        break;
      end
      by_key[$sformatf("%0d/%0d/%0d", slot.carrier, slot.cell_id, slot.last_index)] = slot;
      loaded++;
    end
    $fclose(handle);
    return 1'b1;
  endfunction

  // the slot of a record that was dropped, from the frame start and slot of the snapshot header
  function hoh_snapshot_expected find_slot(int carrier, int unsigned cell_id, longint unsigned frame_start,
                                           int unsigned slot_number, int unsigned slot_samples);
    foreach (by_key[key]) begin
      longint unsigned offset;
      offset = (by_key[key].last_index - frame_start) & INDEX_MASK;
      if (by_key[key].carrier == carrier && by_key[key].cell_id == cell_id && offset < 20 * slot_samples
          && offset / slot_samples == slot_number)
        return by_key[key];
    end
    return null;
  endfunction
endclass
