// The grid is anchored at the cycle t0 of the first antenna 0 beat, whose period opened h cycles
// earlier. Sample j is the j-th index after the preload.
class hoh_tick_grid;
  hoh_bw_e bw;
  longint t0;
  longint unsigned preload;

  function new(hoh_bw_e bw, longint t0, longint unsigned preload);
    this.bw = bw;
    this.t0 = t0;
    this.preload = preload & INDEX_MASK;
  endfunction

  static function int unsigned half_period(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 88;
      BW_3M:   return 44;
      BW_5M:   return 22;
      BW_10M:  return 11;
      BW_15M:  return 7;
      default: return 5;
    endcase
  endfunction

  // beats up to this many cycles off the mid-period cycle keep their index
  static function int unsigned jitter_tolerance(hoh_bw_e bw);
    case (bw)
      BW_1M4:  return 87;
      BW_3M:   return 43;
      BW_5M:   return 21;
      BW_10M:  return 10;
      BW_15M:  return 6;
      default: return 4;
    endcase
  endfunction

  function int unsigned period(longint j);
    if (bw == BW_15M) return (j % 3 == 2) ? 14 : 15;
    return bw_cycles_per_sample(bw);
  endfunction

  function longint tick(longint j);
    longint origin;
    origin = t0 - half_period(bw);
    if (bw == BW_15M) return origin + 44 * (j / 3) + 15 * (j % 3);
    return origin + j * bw_cycles_per_sample(bw);
  endfunction

  function longint mid(longint j);
    return tick(j) + half_period(bw);
  endfunction

  // sample whose period contains the cycle, -1 before the first period
  function longint sample_at(longint cycle);
    longint offset;
    longint rest;
    offset = cycle - (t0 - half_period(bw));
    if (offset < 0) return -1;
    if (bw != BW_15M) return offset / bw_cycles_per_sample(bw);
    rest = offset % 44;
    return 3 * (offset / 44) + (rest < 15 ? 0 : (rest < 30 ? 1 : 2));
  endfunction

  function longint unsigned index(longint j);
    return (preload + longint'(j)) & INDEX_MASK;
  endfunction

  function longint sample_of_index(longint unsigned index_value);
    return longint'((index_value - preload) & INDEX_MASK);
  endfunction

  // nominal tick of an index, which the record latency counts from
  function longint index_tick(longint unsigned index_value);
    return tick(sample_of_index(index_value));
  endfunction
endclass
