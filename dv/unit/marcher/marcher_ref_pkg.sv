package marcher_ref_pkg;

  import ftb_pkg::*;

  localparam longint TLimit = (longint'(1) << FIX_W) - 1;

  // one segment as the marching rules give it
  class ref_segment;
    sample_t  samples [$];
    seg_end_t seg_end;
  endclass

  function automatic longint signed_fix(logic [FIX_W-1:0] value);
    return longint'($signed(value));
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

  function automatic ref_segment ref_march(logic [SLOT_W-1:0] slot, geom_t geom,
                                           logic [FIX_W-1:0] t_start, int len,
                                           logic [FIX_W-1:0] dt_reg);
    ref_segment seg;
    longint dt;
    longint t;
    longint far;
    int n;
    seg = new();
    dt  = (dt_reg == '0) ? 1 : longint'(dt_reg);
    t   = longint'(t_start);
    far = longint'(geom.t_far);
    n   = 0;
    while ((n < len) && (t <= far)) begin
      sample_t s;
      s.slot = slot;
      s.idx = IDX_W'(n);
      s.t = FIX_W'(t);
      s.delta = FIX_W'(dt);
      for (int axis = 0; axis < 3; axis++) begin
        s.pos[axis] = ref_position(geom.org[axis], geom.dir[axis], t);
      end
      seg.samples.push_back(s);
      n++;
      t += dt;
    end
    seg.seg_end.slot   = slot;
    seg.seg_end.count  = CNT_W'(n);
    seg.seg_end.next_t = (t > TLimit) ? FIX_W'(TLimit) : FIX_W'(t);
    seg.seg_end.ended  = (t > far) || (n == 0);
    return seg;
  endfunction

endpackage
