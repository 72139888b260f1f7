// testbench arithmetic mixes int, longint and field widths on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package sched_ref_pkg;

  import hoh_pkg::*;

  // rotator reference: phase of sample n is fw n + offset of the set in force at n, where the
  // order is modulo 2^48 so that an index just past the wrap comes after m
  localparam real ROTATOR_GAIN = 32766.0 / 32768.0;

  function automatic logic [31:0] rotator_phase(hoh_sched_pkg::hoh_rot_params_t params,
                                                longint unsigned index);
    logic [63:0] product;
    longint unsigned distance;
    distance = (index - longint'(params.effective_index)) & 64'hffff_ffff_ffff;
    if (distance[47]) begin
      product = 64'(params.freq_old) * 64'(index[31:0]);
      return product[31:0] + params.offset_old;
    end
    product = 64'(params.freq_new) * 64'(index[31:0]);
    return product[31:0] + params.offset_new;
  endfunction

  function automatic hoh_cplx_t rotator_sample(hoh_cplx_t value, logic [31:0] phase);
    real angle;
    real re;
    real im;
    hoh_cplx_t result;
    angle = 2.0 * 3.14159265358979323846 * real'(phase) / 4294967296.0;
    re = ROTATOR_GAIN * (real'(value.re) * $cos(angle) - real'(value.im) * $sin(angle));
    im = ROTATOR_GAIN * (real'(value.re) * $sin(angle) + real'(value.im) * $cos(angle));
    result.re = 16'($rtoi(re + (re >= 0 ? 0.5 : -0.5)));
    result.im = 16'($rtoi(im + (im >= 0 ? 0.5 : -0.5)));
    return result;
  endfunction

  // queued job as the reference sees it
  class RefJob;
    hoh_job_t job;
    longint   visible;
    longint   eligible_since;
    bit       started;
    bit       dropped;

    function new(hoh_job_t job, longint visible);
      this.job = job;
      this.visible = visible;
      this.eligible_since = -1;
    endfunction
  endclass

  // earliest-deadline reference, written from the scheduling rules alone
  class RefScheduler;
    RefJob  jobs           [$];
    longint fft_free_at;
    longint reader_free_at;
    int     grace;
    int     idle_limit;
    int     drop_window;
    int     errors;
    int     starts;
    int     drops;

    function new();
      grace = 8;
      idle_limit = 12;
      drop_window = 4;
      reset();
    endfunction

    function void reset();
      jobs.delete();
      fft_free_at = 0;
      reader_free_at = 0;
    endfunction

    static function bit same_job(hoh_job_t a, hoh_job_t b);
      return a.job_type == b.job_type && a.carrier == b.carrier && a.antenna == b.antenna &&
          a.entry == b.entry && a.gen == b.gen && a.slot == b.slot && a.symbol == b.symbol &&
          a.start_index == b.start_index;
    endfunction

    static function int beats(hoh_job_t job);
      int points;
      case (job.size)
        FFT_128:  points = 128;
        FFT_256:  points = 256;
        FFT_512:  points = 512;
        FFT_1024: points = 1024;
        FFT_1536: points = 1536;
        default:  points = 2048;
      endcase
      if (job.job_type == JOB_CP) return 3 * points;
      return points / 2;
    endfunction

    static function bit uses_reader(hoh_job_t job);
      return job.job_type inside {JOB_TRACK, JOB_DATA, JOB_SSS, JOB_PSS, JOB_CP};
    endfunction

    // signed distance from now to a deadline, modulo 2^32
    static function longint left(hoh_job_t job, longint now);
      int signed distance;
      distance = int'(job.deadline - 32'(now));
      return longint'(distance);
    endfunction

    function void enqueue(hoh_job_t job, longint now, int delay);
      RefJob entry = new(job, now + delay);
      jobs.push_back(entry);
    endfunction

    function bit eligible(RefJob entry, longint now, bit cp_ready, bit chest_ready,
                          bit pssgen_ready);
      hoh_job_t job = entry.job;
      if (now < entry.visible) return 0;
      if (left(job, now) <= 0) return 0;
      if (job.job_type != JOB_CP && now < fft_free_at) return 0;
      if (uses_reader(job) && now < reader_free_at) return 0;
      if (job.job_type == JOB_CP && !cp_ready) return 0;
      if (job.job_type == JOB_CIR && !chest_ready) return 0;
      if (job.job_type == JOB_REPLICA && !pssgen_ready) return 0;
      return 1;
    endfunction

    // called once a cycle before starts and drops of the cycle are applied
    function void tick(longint now, bit cp_ready, bit chest_ready, bit pssgen_ready);
      foreach (jobs[index]) begin
        RefJob entry = jobs[index];
        if (eligible(entry, now, cp_ready, chest_ready, pssgen_ready)) begin
          if (entry.eligible_since < 0) entry.eligible_since = now;
          if (now - entry.eligible_since > idle_limit) begin
            $error("ref: job type %0d entry %0d index %0d eligible since %0d and not started",
                   job_type_int(entry.job), entry.job.entry, entry.job.start_index,
                   entry.eligible_since);
            errors++;
            entry.eligible_since = now;
          end
        end else begin
          entry.eligible_since = -1;
        end
        if (left(entry.job, now) < -drop_window) begin
          $error("ref: job type %0d index %0d still queued %0d cycles after its deadline",
                 job_type_int(entry.job), entry.job.start_index, -left(entry.job, now));
          errors++;
          jobs.delete(index);
          break;
        end
      end
    endfunction

    static function int job_type_int(hoh_job_t job);
      return int'(job.job_type);
    endfunction

    function int find(hoh_job_t job);
      foreach (jobs[index]) if (same_job(jobs[index].job, job)) return index;
      return -1;
    endfunction

    // a start pulse seen in cycle now; the decision was taken one cycle before
    function void start(hoh_job_t job, longint now);
      int index;
      longint decided;
      decided = now - 1;
      starts++;
      index = find(job);
      if (index < 0) begin
        $error("ref: started job type %0d index %0d was never queued", job_type_int(job),
               job.start_index);
        errors++;
        return;
      end
      if (left(jobs[index].job, decided) <= 0) begin
        $error("ref: job index %0d started at %0d, deadline %0d", job.start_index, decided,
               job.deadline);
        errors++;
      end
      if (job.job_type != JOB_CP && decided < fft_free_at) begin
        $error("ref: fft input overlap, start at %0d, free at %0d", decided, fft_free_at);
        errors++;
      end
      if (uses_reader(job) && decided < reader_free_at) begin
        $error("ref: reader overlap, start at %0d, free at %0d", decided, reader_free_at);
        errors++;
      end
      foreach (jobs[other]) begin
        if (other != index && jobs[other].eligible_since >= 0 &&
            jobs[other].eligible_since <= decided - grace &&
            left(
                jobs[other].job, decided
            ) < left(
                jobs[index].job, decided
            )) begin
          $error("ref: edf order, started deadline %0d while %0d waited since %0d", job.deadline,
                 jobs[other].job.deadline, jobs[other].eligible_since);
          errors++;
        end
      end
      if (job.job_type != JOB_CP) fft_free_at = decided + beats(job);
      if (uses_reader(job)) reader_free_at = decided + beats(job);
      jobs.delete(index);
    endfunction

    static function bit same_drop(hoh_job_t job, hoh_sched_pkg::hoh_drop_t drop);
      return job.job_type == drop.job_type && job.carrier == drop.carrier &&
          job.antenna == drop.antenna && job.entry == drop.entry && job.gen == drop.gen &&
          job.slot == drop.slot && job.symbol == drop.symbol;
    endfunction

    function void drop(hoh_sched_pkg::hoh_drop_t report, longint now);
      int index;
      hoh_job_t job;
      drops++;
      index = -1;
      foreach (jobs[candidate]) if (same_drop(jobs[candidate].job, report)) index = candidate;
      if (index >= 0) job = jobs[index].job;
      if (index < 0) begin
        $error("ref: dropped job entry %0d slot %0d symbol %0d was never queued", report.entry,
               report.slot, report.symbol);
        errors++;
        return;
      end
      if (left(jobs[index].job, now) > 0 || left(jobs[index].job, now) < -drop_window) begin
        $error("ref: job index %0d dropped at %0d, deadline %0d", job.start_index, now,
               job.deadline);
        errors++;
      end
      jobs.delete(index);
    endfunction

    function void discard_carrier(int carrier);
      for (int index = jobs.size() - 1; index >= 0; index--) begin
        if (jobs[index].job.carrier == carrier) jobs.delete(index);
      end
    endfunction

  endclass

endpackage
