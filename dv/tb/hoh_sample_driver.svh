typedef enum {
  JITTER_NONE,
  JITTER_RANDOM,
  JITTER_EDGE
} hoh_jitter_e;

typedef struct {
  longint cycle;
  longint sample;
  logic [31:0] data;
  bit user;
  bit extra;
  int jitter;
} hoh_beat_t;

// faults and timing on top of the sample file, by sample number from the start
class hoh_sample_plan;
  hoh_jitter_e jitter_mode = JITTER_NONE;
  int unsigned jitter_percent = 50;
  bit gap[longint];
  bit overrun[longint];
  bit overflow[longint];
  int forced_jitter[longint];
  int unsigned early_beats = 0;

  function bit special(longint j);
    return overrun.exists(j) || forced_jitter.exists(j);
  endfunction
endclass

// shared by the two antennas of a carrier, which both offer sample 0 in the same cycle
class hoh_carrier_sync;
  longint go_cycle = -1;
  longint t0 = -1;
  bit early_done = 1'b1;
  hoh_tick_grid grid;

  function void clear();
    go_cycle = -1;
    t0 = -1;
    grid = null;
  endfunction
endclass

class hoh_sample_driver;
  typedef enum {
    IDLE,
    EARLY,
    START,
    RUN
  } state_e;

  virtual hoh_sample_if vif;
  int stream;
  int antenna;
  hoh_bw_e bw;
  longint unsigned preload;
  hoh_sample_file file;
  hoh_sample_plan plan;
  hoh_carrier_sync sync;
  hoh_tick_grid grid;

  state_e state = IDLE;
  longint first_sample = 0;
  longint next_sample = 0;
  longint last_planned = -1;
  hoh_beat_t pending[$];
  hoh_beat_t current;
  bit presenting = 1'b0;
  bit valid_driven = 1'b0;
  int unsigned early_left;
  int unsigned late_beats = 0;
  bit stopping = 1'b0;

  hoh_beat_t accepted[$];
  int unsigned sent_gaps = 0;
  int unsigned sent_overruns = 0;
  int unsigned sent_overflows = 0;

  function new(virtual hoh_sample_if vif, int stream, hoh_sample_file file, hoh_carrier_sync sync,
               hoh_sample_plan plan = null);
    this.vif = vif;
    this.stream = stream;
    this.antenna = stream % 2;
    this.file = file;
    this.sync = sync;
    if (plan == null) this.plan = new();
    else this.plan = plan;
  endfunction

  // begin playing at file sample first, as the first beat after a carrier start
  function void start(hoh_bw_e bw, longint unsigned preload, longint first = 0);
    this.bw = bw;
    this.preload = preload;
    first_sample = first;
    next_sample = 1;
    last_planned = -1;
    pending.delete();
    grid = null;
    stopping = 1'b0;
    early_left = (antenna == 1) ? plan.early_beats : 0;
    if (antenna == 0) sync.clear();
    if (antenna == 1 && early_left > 0) sync.early_done = 1'b0;
    state = (early_left > 0) ? EARLY : START;
  endfunction

  // no new beats after the one presented, which is held until taken
  function void stop();
    stopping = 1'b1;
  endfunction

  function bit done();
    return state == IDLE && !presenting;
  endfunction

  function logic [31:0] sample_data(longint j);
    return {file.im[first_sample + j], file.re[first_sample + j]};
  endfunction

  function int pick_jitter(longint j);
    int tolerance;
    tolerance = hoh_tick_grid::jitter_tolerance(bw);
    if (plan.forced_jitter.exists(j)) return plan.forced_jitter[j];
    if (plan.special(j) || plan.special(j - 1) || plan.special(j + 1)) return 0;
    if (plan.jitter_mode == JITTER_NONE || $urandom_range(99, 0) >= plan.jitter_percent) return 0;
    if (plan.jitter_mode == JITTER_EDGE) return $urandom_range(1, 0) ? tolerance : -tolerance;
    return $urandom_range(2 * tolerance, 0) - tolerance;
  endfunction

  // planned beats of sample j, in cycle order
  function void plan_sample(longint j);
    hoh_beat_t beat;
    longint f;
    f = first_sample + j;
    if (f >= file.size()) return;
    if (!file.present[f] || plan.gap.exists(j)) begin
      sent_gaps++;
      return;
    end
    beat.sample = j;
    beat.data = sample_data(j);
    beat.user = file.overflow[f] || plan.overflow.exists(j);
    beat.extra = 1'b0;
    beat.jitter = pick_jitter(j);
    beat.cycle = grid.mid(j) + beat.jitter;
    if (beat.cycle <= last_planned) beat.cycle = last_planned + 1;
    pending.push_back(beat);
    last_planned = beat.cycle;
    if (beat.user) sent_overflows++;
    if (plan.overrun.exists(j)) begin
      beat.extra = 1'b1;
      beat.user = 1'b0;
      beat.data = ~beat.data;
      beat.cycle = last_planned + 1;
      pending.push_back(beat);
      last_planned = beat.cycle;
      sent_overruns++;
    end
  endfunction

  function void present(hoh_beat_t beat, longint cycle);
    current = beat;
    presenting = 1'b1;
    if (beat.cycle >= 0 && cycle > beat.cycle) late_beats++;
    vif.cb.tvalid <= 1'b1;
    valid_driven = 1'b1;
    vif.cb.tdata <= beat.data;
    vif.cb.tuser <= beat.user;
  endfunction

  function void taken(longint cycle);
    hoh_beat_t beat;
    beat = current;
    beat.cycle = cycle;
    presenting = 1'b0;
    if (beat.sample == -1) return;
    accepted.push_back(beat);
    if (beat.sample == 0 && state == START) begin
      grid = new(bw, cycle, preload);
      if (antenna == 0) begin
        sync.t0 = cycle;
        sync.grid = grid;
      end
      state = RUN;
    end
  endfunction

  task run();
    longint cycle;
    hoh_beat_t beat;
    vif.cb.tvalid <= 1'b0;
    vif.cb.tdata <= '0;
    vif.cb.tuser <= '0;
    forever begin
      @(vif.cb);
      cycle = vif.cb.cycle;
      // the design's stream counters clear in reset, so these do too
      if (!vif.cb.rst_n) begin
        presenting = 1'b0;
        state = IDLE;
        pending.delete();
        sent_gaps = 0;
        sent_overruns = 0;
        sent_overflows = 0;
        if (valid_driven) vif.cb.tvalid <= 1'b0;
        valid_driven = 1'b0;
        continue;
      end
      if (presenting && vif.cb.tready) taken(cycle);
      if (presenting) continue;

      // what the next cycle carries
      case (state)
        EARLY: begin
          beat.sample = -1;
          beat.cycle = -1;
          beat.data = '0;
          beat.user = 1'b0;
          beat.extra = 1'b0;
          present(beat, cycle + 1);
          early_left--;
          if (early_left == 0) begin
            sync.early_done = 1'b1;
            state = START;
          end
        end
        START: begin
          if (antenna == 0 && sync.early_done && sync.go_cycle < 0) sync.go_cycle = cycle + 2;
          if (sync.go_cycle >= 0 && cycle + 1 >= sync.go_cycle && first_sample < file.size()) begin
            beat.sample = 0;
            beat.cycle = -1;
            beat.data = sample_data(0);
            beat.user = file.overflow[first_sample] || plan.overflow.exists(0);
            beat.extra = 1'b0;
            beat.jitter = 0;
            if (beat.user) sent_overflows++;
            present(beat, cycle + 1);
          end
        end
        RUN: begin
          if (stopping) state = IDLE;
          else begin
            while ((pending.size() == 0 || pending[$].cycle < cycle + 4 * grid.period(0))
                   && first_sample + next_sample < file.size()) begin
              plan_sample(next_sample);
              next_sample++;
            end
            if (pending.size() > 0 && pending[0].cycle <= cycle + 1) present(pending.pop_front(), cycle + 1);
            else if (pending.size() == 0 && first_sample + next_sample >= file.size()) state = IDLE;
          end
        end
        default: ;
      endcase
      if (!presenting && valid_driven) begin
        vif.cb.tvalid <= 1'b0;
        valid_driven = 1'b0;
      end
    end
  endtask
endclass
