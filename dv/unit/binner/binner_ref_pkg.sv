package binner_ref_pkg;

  import ftb_pkg::*;

  typedef enum int {
    CLOSE_FULL,
    CLOSE_AGED,
    CLOSE_EARLY
  } close_kind_e;

  function automatic int brick_of(sample_t s);
    return int'(s.pos[0][23:22]) + 4 * int'(s.pos[1][23:22]) + 16 * int'(s.pos[2][23:22]);
  endfunction

  class binner_bin;
    int unsigned number;
    int brick;
    longint open_cycle;
    longint close_cycle;
    close_kind_e kind;
    sample_t samples[$];
    int unsigned sent;
    longint first_shown;
    bit late_reported;

    function new(int unsigned number, int brick, longint open_cycle);
      this.number = number;
      this.brick = brick;
      this.open_cycle = open_cycle;
      this.close_cycle = -1;
      this.sent = 0;
      this.first_shown = -1;
      this.late_reported = 0;
    endfunction
  endclass

  // input side of the binner, one call of step() per clock cycle
  class binner_ref;
    int unsigned num_bins;
    int unsigned bin_depth;
    int unsigned age_limit;

    binner_bin brick_bin[NUM_BRICKS];
    binner_bin open_bins[$];
    binner_bin drain_queue[$];
    binner_bin closed_now[$];
    int unsigned bins_made;
    longint last_bin_done;

    // what the stimulus reached
    int unsigned closes_full;
    int unsigned closes_aged;
    int unsigned closes_early;
    int unsigned opens_at_early;
    int unsigned age_and_full;
    int unsigned joins_at_last_cycle;
    int unsigned opens_at_age;
    int unsigned fills_at_last_cycle;
    int unsigned peak_in_use;
    int unsigned taken_without_free;

    function new(int unsigned num_bins, int unsigned bin_depth, int unsigned age_limit);
      this.num_bins  = num_bins;
      this.bin_depth = bin_depth;
      this.age_limit = age_limit;
      clear();
      closes_full = 0;
      closes_aged = 0;
      closes_early = 0;
      opens_at_early = 0;
      age_and_full = 0;
      joins_at_last_cycle = 0;
      opens_at_age = 0;
      fills_at_last_cycle = 0;
      peak_in_use = 0;
      taken_without_free = 0;
    endfunction

    function void clear();
      foreach (brick_bin[b]) brick_bin[b] = null;
      open_bins.delete();
      drain_queue.delete();
      closed_now.delete();
      bins_made = 0;
      last_bin_done = -1_000_000;
    endfunction

    function int unsigned in_use();
      return open_bins.size() + drain_queue.size();
    endfunction

    // a bin counts as free from the cycle after its last sample left
    function int free_bins();
      return int'(num_bins) - int'(in_use());
    endfunction

    function bit joinable(int brick, longint cycle);
      return brick_bin[brick] != null && cycle - brick_bin[brick].open_cycle < age_limit;
    endfunction

    function bit stall_allowed(sample_t s, longint cycle);
      return !joinable(brick_of(s), cycle) && free_bins() <= 0;
    endfunction

    function bit empty();
      return open_bins.size() == 0 && drain_queue.size() == 0;
    endfunction

    // samples of closed bins not yet taken at the output
    function int unsigned closed_held();
      int unsigned n = 0;
      foreach (drain_queue[i]) n += drain_queue[i].samples.size() - drain_queue[i].sent;
      return n;
    endfunction

    function int unsigned held();
      int unsigned n = 0;
      foreach (open_bins[i]) n += open_bins[i].samples.size();
      foreach (drain_queue[i]) n += drain_queue[i].samples.size() - drain_queue[i].sent;
      return n;
    endfunction

    function sample_t head_sample();
      return drain_queue[0].samples[drain_queue[0].sent];
    endfunction

    // the head sample was taken at the output in this cycle
    function void take_head(longint cycle);
      binner_bin bin = drain_queue[0];
      bin.sent++;
      if (bin.sent == bin.samples.size()) begin
        void'(drain_queue.pop_front());
        last_bin_done = cycle;
      end
    endfunction

    function void close(binner_bin bin, close_kind_e kind, longint cycle);
      bin.kind = kind;
      bin.close_cycle = cycle;
      brick_bin[bin.brick] = null;
      foreach (open_bins[i]) begin
        if (open_bins[i] == bin) begin
          open_bins.delete(i);
          break;
        end
      end
      drain_queue.push_back(bin);
      closed_now.push_back(bin);
      case (kind)
        CLOSE_FULL: closes_full++;
        CLOSE_AGED: closes_aged++;
        default: closes_early++;
      endcase
    endfunction

    // age closes and an early close of the oldest open bin first, then the sample of this
    // cycle if one was taken; the caller has checked that an early close was allowed
    function binner_bin step(longint cycle, bit taken, sample_t s, bit early = 0);
      int brick;
      binner_bin bin;
      bit aged_now = 0;
      closed_now.delete();
      for (int i = 0; i < open_bins.size(); i++) begin
        if (cycle - open_bins[i].open_cycle >= age_limit) begin
          close(open_bins[i], CLOSE_AGED, cycle);
          aged_now = 1;
          i--;
        end
      end
      if (early && open_bins.size() > 0) close(open_bins[0], CLOSE_EARLY, cycle);
      if (!taken) return null;
      brick = brick_of(s);
      bin   = brick_bin[brick];
      if (bin != null && cycle - bin.open_cycle == age_limit - 1) joins_at_last_cycle++;
      if (bin == null) begin
        foreach (closed_now[i]) begin
          if (closed_now[i].brick == brick && closed_now[i].kind == CLOSE_AGED) opens_at_age++;
          if (closed_now[i].brick == brick && closed_now[i].kind == CLOSE_EARLY) opens_at_early++;
        end
        if (free_bins() <= 0) taken_without_free++;
        bin = new(bins_made, brick, cycle);
        bins_made++;
        brick_bin[brick] = bin;
        open_bins.push_back(bin);
      end
      bin.samples.push_back(s);
      if (bin.samples.size() == bin_depth) begin
        if (cycle - bin.open_cycle == age_limit - 1) fills_at_last_cycle++;
        if (aged_now) age_and_full++;
        close(bin, CLOSE_FULL, cycle);
      end
      if (in_use() > peak_in_use) peak_in_use = in_use();
      return bin;
    endfunction
  endclass

endpackage
