package marcher_ref_pkg;

  import ftb_pkg::*;

  localparam longint TLimit = (longint'(1) << FIX_W) - 1;
  localparam int ParallelLimit = 1 << 10;

  // RECIP_SEED of the specification appendix
  localparam int RecipSeed[64] = '{
      65028, 64035, 63072, 62138, 61231, 60350, 59494, 58662, 57852, 57065, 56299, 55554,
      54828, 54120, 53431, 52759, 52103, 51464, 50840, 50231, 49637, 49056, 48489, 47935,
      47393, 46864, 46346, 45839, 45344, 44859, 44384, 43919, 43464, 43019, 42582, 42154,
      41734, 41323, 40920, 40525, 40137, 39756, 39383, 39017, 38657, 38304, 37958, 37617,
      37283, 36954, 36631, 36314, 36003, 35696, 35395, 35099, 34808, 34521, 34239, 33962,
      33689, 33421, 33157, 32897
  };

  // scene occupancy as the scene image holds it
  class ref_grid;
    bit coarse[4096];
    logic [63:0] fine[4096];

    function void clear();
      for (int c = 0; c < 4096; c++) begin
        coarse[c] = 1'b0;
        fine[c]   = '0;
      end
    endfunction

    function bit occupied(logic [2:0][FIX_W-1:0] pos);
      int c;
      int f;
      c = int'(pos[0] >> 20) + 16 * int'(pos[1] >> 20) + 256 * int'(pos[2] >> 20);
      f = int'((pos[0] >> 18) & 3) + 4 * int'((pos[1] >> 18) & 3) + 16 * int'((pos[2] >> 18) & 3);
      return coarse[c] && fine[c][f];
    endfunction

    function logic [AXI_DATA_W-1:0] coarse_beat(int beat);
      logic [AXI_DATA_W-1:0] data;
      for (int bit_index = 0; bit_index < AXI_DATA_W; bit_index++) begin
        data[bit_index] = coarse[256*beat+bit_index];
      end
      return data;
    endfunction

    function logic [AXI_DATA_W-1:0] fine_beat(int beat);
      return {fine[4*beat+3], fine[4*beat+2], fine[4*beat+1], fine[4*beat]};
    endfunction
  endclass

  // one segment as the marching rules give it
  class ref_segment;
    sample_t samples [$];
    seg_end_t seg_end;
    bit prev_occupied;
  endclass

  function automatic longint signed_fix(logic [FIX_W-1:0] value);
    return longint'($signed(value));
  endfunction

  function automatic longint shift(longint value, int amount);
    return (amount >= 0) ? (value <<< amount) : (value >>> -amount);
  endfunction

  function automatic int bit_length(longint value);
    int length;
    length = 0;
    while (value != 0) begin
      value = value >> 1;
      length++;
    end
    return length;
  endfunction

  // reciprocal of one direction component, zero for a parallel axis
  function automatic logic [INV_W-1:0] ref_recip(logic [FIX_W-1:0] dir, output bit parallel);
    longint d;
    longint a;
    longint m;
    longint y;
    int e;
    d = signed_fix(dir);
    a = (d < 0) ? -d : d;
    parallel = a < ParallelLimit;
    if (parallel) begin
      return '0;
    end
    e = bit_length(a) - 1;
    m = shift(a, 15 - e);
    y = RecipSeed[(m>>9)&63];
    repeat (2) begin
      longint b;
      longint c;
      b = (m * y) >>> 15;
      c = (longint'(1) << 17) - b;
      y = (y * c) >>> 16;
    end
    y = shift(y, 22 - e);
    return INV_W'((d < 0) ? -y : y);
  endfunction

  function automatic void fill_recip(ref geom_t geom);
    for (int axis = 0; axis < 3; axis++) begin
      bit parallel;
      geom.inv[axis] = ref_recip(geom.dir[axis], parallel);
      geom.parallel[axis] = parallel;
    end
  endfunction

  function automatic logic [FIX_W-1:0] ref_position(logic [FIX_W-1:0] org, logic [FIX_W-1:0] dir,
                                                    longint t);
    longint sum;
    sum = (signed_fix(org) <<< 5) + ((t * signed_fix(dir)) >>> 17);
    if (sum < 0) begin
      sum = 0;
    end
    if (sum > TLimit) begin
      sum = TLimit;
    end
    return FIX_W'(sum);
  endfunction

  // every grid point from t_start on, examined in order
  function automatic ref_segment ref_march(ref_grid grid, logic [SLOT_W-1:0] slot, geom_t geom,
                                           logic [FIX_W-1:0] t_start, bit prev_occupied,
                                           int len, int contact, logic [FIX_W-1:0] dt_reg);
    ref_segment seg;
    longint dt;
    longint t;
    longint far;
    int n;
    int limit;
    bit contact_seen;
    seg = new();
    dt = (dt_reg == '0) ? 1 : longint'(dt_reg);
    t = longint'(t_start);
    far = longint'(geom.t_far);
    n = 0;
    limit = len;
    contact_seen = 1'b0;
    while ((n < limit) && (t <= far)) begin
      logic [2:0][FIX_W-1:0] pos;
      bit occupied;
      for (int axis = 0; axis < 3; axis++) begin
        pos[axis] = ref_position(geom.org[axis], geom.dir[axis], t);
      end
      occupied = grid.occupied(pos);
      if (occupied) begin
        sample_t s;
        if (!prev_occupied && !contact_seen) begin
          contact_seen = 1'b1;
          if ((contact != 0) && (n + contact < limit)) begin
            limit = n + contact;
          end
        end
        s.slot = slot;
        s.idx = IDX_W'(n);
        s.head = 1'b0;
        s.t = FIX_W'(t);
        s.delta = FIX_W'(dt);
        s.pos = pos;
        seg.samples.push_back(s);
        n++;
      end
      prev_occupied = occupied;
      t += dt;
    end
    // a full segment resumes at the ray's next occupied point, or ends the ray if none is left
    if (n == limit) begin
      while (t <= far) begin
        logic [2:0][FIX_W-1:0] pos;
        for (int axis = 0; axis < 3; axis++) begin
          pos[axis] = ref_position(geom.org[axis], geom.dir[axis], t);
        end
        if (grid.occupied(pos)) begin
          break;
        end
        prev_occupied = 1'b0;
        t += dt;
      end
    end
    seg.seg_end.slot     = slot;
    seg.seg_end.proposal = 1'b0;
    seg.seg_end.done     = 1'b0;
    seg.seg_end.count    = CNT_W'(n);
    seg.seg_end.next_t  = (t > TLimit) ? FIX_W'(TLimit) : FIX_W'(t);
    seg.seg_end.ended   = (t > far) || (n == 0);
    seg.seg_end.contact = contact_seen;
    seg.prev_occupied   = prev_occupied;
    return seg;
  endfunction

  // uniform marching, every grid point a sample
  function automatic int ref_uniform_count(geom_t geom, logic [FIX_W-1:0] t_start,
                                           logic [FIX_W-1:0] dt_reg);
    longint dt;
    dt = (dt_reg == '0) ? 1 : longint'(dt_reg);
    if (longint'(t_start) > longint'(geom.t_far)) begin
      return 0;
    end
    return int'((longint'(geom.t_far) - longint'(t_start)) / dt + 1);
  endfunction

  // a ray with the proposal pass: its occupied intervals of S = 2^P grid points
  class ref_interval;
    longint first_k;
    longint anchor_k;
    bit contact;
    bit occupied[$];
  endclass

  class ref_proposal_ray;
    logic [SLOT_W-1:0] slot;
    geom_t geom;
    longint t_start;
    longint dt;
    int p;
    ref_interval intervals[$];

    function logic [2:0][FIX_W-1:0] position(longint k);
      logic [2:0][FIX_W-1:0] pos;
      for (int axis = 0; axis < 3; axis++) begin
        pos[axis] = ref_position(geom.org[axis], geom.dir[axis], t_start + k * dt);
      end
      return pos;
    endfunction

    function longint t_of(longint k);
      return t_start + k * dt;
    endfunction

    function sample_t proposal_sample(int index, int idx);
      sample_t s;
      longint delta;
      delta = dt << p;
      s.slot = slot;
      s.idx = IDX_W'(idx);
      s.head = 1'b1;
      s.t = FIX_W'(t_of(intervals[index].anchor_k));
      s.pos = position(intervals[index].anchor_k);
      s.delta = (delta > TLimit) ? FIX_W'(TLimit) : FIX_W'(delta);
      return s;
    endfunction
  endclass

  // every grid point of the ray in order, grouped into intervals from grid point 0
  function automatic ref_proposal_ray ref_proposal_walk(ref_grid grid, logic [SLOT_W-1:0] slot,
                                                        geom_t geom, logic [FIX_W-1:0] t_start,
                                                        int p, logic [FIX_W-1:0] dt_reg);
    ref_proposal_ray ray;
    ref_interval current;
    longint size;
    longint k;
    bit prev_occupied;
    ray = new();
    ray.slot = slot;
    ray.geom = geom;
    ray.t_start = longint'(t_start);
    ray.dt = (dt_reg == '0) ? 1 : longint'(dt_reg);
    ray.p = p;
    size = longint'(1) << p;
    prev_occupied = 1'b0;
    k = 0;
    while (ray.t_of(k) <= longint'(geom.t_far)) begin
      bit occupied;
      if (k % size == 0) begin
        if (current != null) begin
          prev_occupied = current.anchor_k >= 0;
          if (prev_occupied) begin
            ray.intervals.push_back(current);
          end
        end
        current = new();
        current.first_k = k;
        current.anchor_k = -1;
        current.contact = 1'b0;
      end
      occupied = grid.occupied(ray.position(k));
      current.occupied.push_back(occupied);
      if (occupied && (current.anchor_k < 0)) begin
        current.anchor_k = k;
        current.contact = !prev_occupied;
      end
      k++;
    end
    if ((current != null) && (current.anchor_k >= 0)) begin
      ray.intervals.push_back(current);
    end
    return ray;
  endfunction

  // a grid point the main pass tests: f + i S / n inside the interval and not past t_far
  typedef struct {
    longint k;
    bit occupied;
    int code;
    int i;
    bit contact;
  } ref_main_point_t;

  function automatic void ref_main_points(ref_proposal_ray ray, int index, int code,
                                          ref ref_main_point_t points[$]);
    ref_interval iv;
    int count;
    int step;
    iv = ray.intervals[index];
    if (code == 0) begin
      return;
    end
    count = 1 << (code - 1);
    step = (1 << ray.p) / count;
    for (int i = 0; i < count; i++) begin
      ref_main_point_t point;
      longint k;
      k = iv.anchor_k + i * step;
      if ((k - iv.first_k >= (1 << ray.p)) || (k - iv.first_k >= iv.occupied.size())) begin
        break;
      end
      point.k = k;
      point.occupied = iv.occupied[k-iv.first_k];
      point.code = code;
      point.i = i;
      point.contact = iv.contact && (i == 0);
      points.push_back(point);
    end
  endfunction

  function automatic sample_t ref_main_sample(ref_proposal_ray ray, ref_main_point_t point,
                                              int idx);
    sample_t s;
    longint delta;
    delta = ray.dt * ((1 << ray.p) >> (point.code - 1));
    s.slot = ray.slot;
    s.idx = IDX_W'(idx);
    s.head = 1'b0;
    s.t = FIX_W'(ray.t_of(point.k));
    s.pos = ray.position(point.k);
    s.delta = (delta > TLimit) ? FIX_W'(TLimit) : FIX_W'(delta);
    return s;
  endfunction

endpackage
