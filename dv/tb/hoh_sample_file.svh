// a line per sample: I, Q, overflow, present
class hoh_sample_file;
  string path;
  shortint re[$];
  shortint im[$];
  bit overflow[$];
  bit present[$];

  function new(string path = "");
    this.path = path;
  endfunction

  function bit load();
    int handle;
    int fields;
    int value_re;
    int value_im;
    int value_overflow;
    int value_present;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      hoh_tb_log::fail("sample_file", $sformatf("cannot open %s", path));
      return 1'b0;
    end
    while (!$feof(handle)) begin
      fields = $fscanf(handle, "%d %d %d %d\n", value_re, value_im, value_overflow, value_present);
      if (fields <= 0) break;
      if (fields != 4 || value_re < -32768 || value_re > 32767 || value_im < -32768 || value_im > 32767) begin
        hoh_tb_log::fail("sample_file", $sformatf("%s line %0d unreadable", path, re.size() + 1));
        $fclose(handle);
        return 1'b0;
      end
      add(value_re, value_im, value_overflow != 0, value_present != 0);
    end
    $fclose(handle);
    return hoh_tb_log::check(re.size() > 0, "sample_file", $sformatf("%s holds no sample", path));
  endfunction

  function void add(int value_re, int value_im, bit value_overflow, bit value_present);
    re.push_back(shortint'(value_re));
    im.push_back(shortint'(value_im));
    overflow.push_back(value_overflow);
    present.push_back(value_present);
  endfunction

  function void save(string out_path);
    int handle;
    handle = $fopen(out_path, "w");
    foreach (re[j]) $fdisplay(handle, "%0d %0d %0d %0d", re[j], im[j], overflow[j], present[j]);
    $fclose(handle);
  endfunction

  function int size();
    return re.size();
  endfunction
endclass
