typedef struct {
  bit [3:0]  id;
  bit [39:0] addr;
  int        len;
  int        beat;
  longint    due;
  bit [1:0]  err_resp;
  int        err_beat;
} axi_burst_t;

typedef struct {
  bit [3:0] id;
  bit [1:0] resp;
  longint   due;
  bit [39:0] addr;
} axi_bresp_t;

typedef struct {
  bit [39:0] addr;
  int        len;
  longint    cycle;
} axi_write_log_t;

typedef struct {
  bit [3:0]  id;
  bit [39:0] addr;
  int        len;
  longint    cycle;
} axi_read_log_t;

typedef struct {
  bit [39:0] addr;
  bit [1:0]  resp;
  longint    cycle;
} axi_b_log_t;

// responses other than OKAY for every beat or burst in [lo, hi)
typedef struct {
  bit        write;
  bit [39:0] lo;
  bit [39:0] hi;
  bit [1:0]  resp;
} axi_err_range_t;

class axi_mem;

  virtual ftb_axi_if vif;
  virtual ftb_ctl_if ctl;

  // sparse memory of 32-byte beats, indexed by address bits 39:5
  bit [255:0] mem[bit [34:0]];
  int unsigned beat_writes[bit [34:0]];

  // timing knobs, percentages and cycle ranges
  int unsigned ar_ready_pct = 70;
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct  = 80;
  int unsigned r_valid_pct  = 80;
  int unsigned b_valid_pct  = 80;
  int unsigned r_lat_min = 2,  r_lat_max = 30;
  int unsigned b_lat_min = 1,  b_lat_max = 20;

  // error injection, counted from arm_errors()
  bit          rd_err_beat[int unsigned];
  bit          wr_err_resp[int unsigned];
  int unsigned rd_beats_since_arm;
  int unsigned b_since_arm;
  int unsigned rd_errors_sent;
  int unsigned wr_errors_sent;
  bit [1:0]       rd_resp_at[int unsigned];
  bit [1:0]       wr_resp_at[int unsigned];
  axi_err_range_t err_ranges[$];

  // Hint bursts with a response other than OKAY, keyed by the hint read or hint write burst
  // counted from arm_errors(). A read entry answers every beat of the burst with the response,
  // or only the beat of hint_rd_beat_at when that holds the same key.
  bit [1:0]       hint_rd_resp_at[int unsigned];
  int unsigned    hint_rd_beat_at[int unsigned];
  bit [1:0]       hint_wr_resp_at[int unsigned];
  int unsigned    hint_ar_since_arm;
  int unsigned    hint_aw_since_arm;
  axi_read_log_t  hint_rd_err_log[$];
  axi_write_log_t hint_wr_err_log[$];

  // hint surfaces the running frames may write and read, as [lo, hi) byte windows
  bit [39:0]   hint_write_lo[$];
  bit [39:0]   hint_write_hi[$];
  bit [39:0]   hint_read_lo[$];
  bit [39:0]   hint_read_hi[$];

  // Reads of different IDs are answered in any order and their beats
  // interleave; r_switch_pct is the chance of leaving a burst between beats.
  int unsigned r_switch_pct = 30;

  // Fixed-pace gaps for tests that place an event at an exact cycle: each AR
  // waits exactly one cycle for its ready, and every r_pace_gap-th beat of a
  // burst follows one cycle without read data.
  bit          ar_pace;
  int unsigned r_pace_gap;
  bit          r_gap_taken;

  // the read beat at r_hold_addr held back, then driven so that it is taken on the edge after the
  // sample at cycle r_release_at
  bit          r_hold_beat;
  bit [39:0]   r_hold_addr;
  longint      r_release_at = -1;
  longint      last_r_hold_cycle = -1;

  // read data of one ID held back, and write responses held for a timed release
  int          r_hold_id = -1;
  bit          b_hold;
  int unsigned b_free;
  longint      b_release_at = -1;

  // Write guard: with guard_on, a write burst outside every window and a second write of a
  // beat since the last clear_write_log fail the test at once.
  bit          guard_on;
  bit [39:0]   guard_lo[$];
  bit [39:0]   guard_hi[$];
  int unsigned guard_faults;

  // channel state
  axi_burst_t  rd_q[$];
  axi_burst_t  aw_q[$];
  axi_bresp_t  b_q[$];
  int unsigned reads_out;
  int unsigned writes_out;
  longint      cyc;

  // previous sample, for the stability checks
  bit          ar_wait, aw_wait, w_wait;
  bit [3:0]    ar_id_q, aw_id_q;
  bit [39:0]   ar_addr_q, aw_addr_q;
  bit [7:0]    ar_len_q, aw_len_q;
  bit [2:0]    ar_size_q, aw_size_q;
  bit [1:0]    ar_burst_q, aw_burst_q;
  bit [255:0]  w_data_q;
  bit          w_last_q;
  bit [31:0]   w_strb_q;
  bit          r_drv, b_drv;
  bit [3:0]    r_drv_id;
  int          r_last_id = -1;

  // statistics
  int unsigned ar_count, aw_count, r_beats, w_beats, b_count;
  int unsigned hint_ar_count, hint_r_beats, hint_aw_count;
  int unsigned r_interleaved, r_overtaken;
  int unsigned ar_beside_other_id;
  longint      w_ready_cycles, live_cycles;
  int unsigned max_reads_out, max_writes_out;
  axi_write_log_t write_log[$];
  axi_read_log_t  read_log[$];
  axi_b_log_t     b_log[$];
  longint         last_b_cycle = -1;

  function new(virtual ftb_axi_if vif, virtual ftb_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
  endfunction

  // memory access
  function automatic bit [255:0] read_beat(bit [39:0] addr);
    bit [34:0] key = addr[39:5];
    if (mem.exists(key)) return mem[key];
    return {8{32'hDEAD_BEEF}};
  endfunction

  function automatic void write_beat(bit [39:0] addr, bit [255:0] data);
    mem[addr[39:5]] = data;
  endfunction

  // 64 little-endian words, one descriptor
  function automatic void write_words(bit [39:0] addr, bit [31:0] words[64]);
    for (int beat = 0; beat < 8; beat++) begin
      bit [255:0] data;
      for (int k = 0; k < 8; k++) data[32*k +: 32] = words[8*beat + k];
      write_beat(addr + 40'(32 * beat), data);
    end
  endfunction

  function automatic void add_err_range(bit write, bit [39:0] base, longint unsigned bytes, bit [1:0] resp);
    axi_err_range_t range;
    range.write = write;
    range.lo    = base;
    range.hi    = base + 40'(bytes);
    range.resp  = resp;
    err_ranges.push_back(range);
  endfunction

  function automatic bit [1:0] range_resp(bit write, bit [39:0] addr);
    foreach (err_ranges[i])
      if (err_ranges[i].write == write && addr >= err_ranges[i].lo && addr < err_ranges[i].hi)
        return err_ranges[i].resp;
    return 2'b00;
  endfunction

  function automatic bit beat_present(bit [39:0] addr);
    return mem.exists(addr[39:5]);
  endfunction

  function automatic void clear_range(bit [39:0] base, longint unsigned bytes);
    for (longint unsigned offset = 0; offset < bytes; offset += 32) begin
      bit [34:0] key = 35'((base + 40'(offset)) >> 5);
      if (mem.exists(key)) mem.delete(key);
      if (beat_writes.exists(key)) beat_writes.delete(key);
    end
  endfunction

  function automatic void guard_window(bit [39:0] base, longint unsigned bytes);
    guard_lo.push_back(base);
    guard_hi.push_back(base + 40'(bytes));
    guard_on = 1;
  endfunction

  function automatic void guard_off();
    guard_lo.delete();
    guard_hi.delete();
    guard_on = 0;
  endfunction

  function automatic bit guarded(bit [39:0] addr, int unsigned bytes);
    foreach (guard_lo[i])
      if (addr >= guard_lo[i] && longint'(addr) + bytes <= longint'(guard_hi[i])) return 1;
    return 0;
  endfunction

  function automatic void guard_fail(string msg);
    guard_faults++;
    if (guard_faults <= 8) tb_fail(msg);
  endfunction

  function automatic void hint_write_window(bit [39:0] base, longint unsigned bytes);
    hint_write_lo.push_back(base);
    hint_write_hi.push_back(base + 40'(bytes));
  endfunction

  function automatic void hint_read_window(bit [39:0] base, longint unsigned bytes);
    hint_read_lo.push_back(base);
    hint_read_hi.push_back(base + 40'(bytes));
  endfunction

  function automatic void hint_windows_off();
    hint_write_lo.delete();
    hint_write_hi.delete();
    hint_read_lo.delete();
    hint_read_hi.delete();
  endfunction

  function automatic bit in_windows(bit [39:0] lo[$], bit [39:0] hi[$], bit [39:0] addr, int unsigned bytes);
    foreach (lo[i])
      if (addr >= lo[i] && longint'(addr) + bytes <= longint'(hi[i])) return 1;
    return 0;
  endfunction

  function automatic int unsigned reads_outstanding(bit [3:0] id);
    int unsigned count = 0;
    foreach (rd_q[i]) if (rd_q[i].id == id) count++;
    return count;
  endfunction

  function automatic void set_latency(int unsigned read_min, int unsigned read_max, int unsigned write_min,
                                      int unsigned write_max);
    r_lat_min = read_min;
    r_lat_max = read_max;
    b_lat_min = write_min;
    b_lat_max = write_max;
  endfunction

  function automatic void clear_write_log();
    write_log.delete();
    beat_writes.delete();
    b_log.delete();
  endfunction

  function automatic void set_timing(string profile);
    case (profile)
      // short latency that still leaves gaps and backpressure on every channel;
      // the rate tests run on it, so the write data bound drops by 5%
      "quick": begin
        ar_ready_pct = 90; aw_ready_pct = 90; w_ready_pct = 95;
        r_valid_pct = 90; b_valid_pct = 90;
        r_lat_min = 1; r_lat_max = 4; b_lat_min = 1; b_lat_max = 4;
      end
      "late_b": begin
        ar_ready_pct = 70; aw_ready_pct = 60; w_ready_pct = 75;
        r_valid_pct = 80; b_valid_pct = 90;
        r_lat_min = 2; r_lat_max = 30; b_lat_min = 100; b_lat_max = 180;
      end
      "slow": begin
        ar_ready_pct = 30; aw_ready_pct = 30; w_ready_pct = 40;
        r_valid_pct = 40; b_valid_pct = 40;
        r_lat_min = 5; r_lat_max = 60; b_lat_min = 5; b_lat_max = 60;
      end
      default: begin
        ar_ready_pct = 70; aw_ready_pct = 70; w_ready_pct = 80;
        r_valid_pct = 80; b_valid_pct = 80;
        r_lat_min = 2; r_lat_max = 30; b_lat_min = 1; b_lat_max = 20;
      end
    endcase
  endfunction

  function automatic void arm_errors();
    rd_err_beat.delete();
    wr_err_resp.delete();
    rd_resp_at.delete();
    wr_resp_at.delete();
    err_ranges.delete();
    hint_rd_resp_at.delete();
    hint_rd_beat_at.delete();
    hint_wr_resp_at.delete();
    hint_rd_err_log.delete();
    hint_wr_err_log.delete();
    hint_ar_since_arm = 0;
    hint_aw_since_arm = 0;
    rd_beats_since_arm = 0;
    b_since_arm = 0;
    rd_errors_sent = 0;
    wr_errors_sent = 0;
  endfunction

  function automatic void reset_state();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    reads_out = 0;
    writes_out = 0;
    ar_wait = 0;
    aw_wait = 0;
    w_wait = 0;
    r_drv = 0;
    r_last_id = -1;
    r_gap_taken = 0;
    r_hold_beat = 0;
    b_drv = 0;
    b_hold = 0;
    b_free = 0;
    b_release_at = -1;
  endfunction

  task automatic drive_idle();
    vif.arready = 1'b0;
    vif.awready = 1'b0;
    vif.wready  = 1'b0;
    vif.rvalid  = 1'b0;
    vif.rid     = '0;
    vif.rdata   = '0;
    vif.rresp   = '0;
    vif.rlast   = 1'b0;
    vif.bvalid  = 1'b0;
    vif.bid     = '0;
    vif.bresp   = '0;
  endtask

  task automatic drive();
    if (ctl.rst_n !== 1'b1) begin
      reset_state();
      drive_idle();
      return;
    end
    vif.arready = ar_pace ? ar_wait : chance(ar_ready_pct);
    vif.awready = chance(aw_ready_pct);
    vif.wready  = chance(w_ready_pct);

    // read data, held until taken
    if (!r_drv) begin
      int pick = pick_read();
      if (pick >= 0) begin
        bit [39:0] addr = rd_q[pick].addr + 40'(32 * rd_q[pick].beat);
        bit [1:0] resp = range_resp(1'b0, addr);
        if (rd_err_beat.exists(rd_beats_since_arm)) resp = 2'b10;
        if (rd_resp_at.exists(rd_beats_since_arm)) resp = rd_resp_at[rd_beats_since_arm];
        if (rd_q[pick].err_resp != 2'b00 && (rd_q[pick].err_beat < 0 || rd_q[pick].err_beat == rd_q[pick].beat))
          resp = rd_q[pick].err_resp;
        vif.rvalid = 1'b1;
        vif.rid    = rd_q[pick].id;
        vif.rdata  = read_beat(addr);
        vif.rresp  = resp;
        vif.rlast  = (rd_q[pick].beat == rd_q[pick].len);
        r_drv      = 1'b1;
        r_drv_id   = rd_q[pick].id;
      end else begin
        vif.rvalid = 1'b0;
        vif.rdata  = {8{32'($urandom())}};
        vif.rresp  = 2'($urandom());
        vif.rlast  = 1'($urandom());
      end
    end

    // write response, held until taken
    if (!b_drv && b_q.size() > 0 && b_q[0].due <= cyc + 1 &&
        (b_hold ? (b_free > 0 ? chance(b_valid_pct) : ctl.cycle == b_release_at) : chance(b_valid_pct))) begin
      if (b_hold && b_free > 0) b_free--;
      vif.bvalid = 1'b1;
      vif.bid    = b_q[0].id;
      vif.bresp  = b_q[0].resp;
      b_drv = 1'b1;
    end else if (!b_drv) begin
      vif.bvalid = 1'b0;
      vif.bresp  = 2'($urandom());
    end
  endtask

  task automatic sample();
    bit ar_hs, aw_hs, w_hs, r_hs, b_hs;
    bit in_reset;
    cyc++;
    in_reset = ctl.since_reset <= RELEASE_SAMPLES;
    if (in_reset) begin
      if (vif.arvalid !== 1'b0 || vif.awvalid !== 1'b0 || vif.wvalid !== 1'b0 ||
          vif.rready !== 1'b0 || vif.bready !== 1'b0)
        tb_fail($sformatf("AXI valid or ready high in reset (ar %b aw %b w %b r %b b %b)",
                          vif.arvalid, vif.awvalid, vif.wvalid, vif.rready, vif.bready));
      if (ctl.rst_n !== 1'b1) reset_state();
      return;
    end

    live_cycles++;
    if (vif.wready) w_ready_cycles++;

    ar_hs = vif.arvalid && vif.arready;
    aw_hs = vif.awvalid && vif.awready;
    w_hs  = vif.wvalid && vif.wready;
    r_hs  = vif.rvalid && vif.rready;
    b_hs  = vif.bvalid && vif.bready;

    if ($isunknown({vif.arvalid, vif.awvalid, vif.wvalid, vif.rready, vif.bready}))
      tb_fail("AXI valid or ready unknown");

    // manager must not withdraw or change a pending request
    if (ar_wait && (!vif.arvalid || vif.arid != ar_id_q || vif.araddr != ar_addr_q ||
                    vif.arlen != ar_len_q || vif.arsize != ar_size_q || vif.arburst != ar_burst_q))
      tb_fail("AR changed or dropped while waiting for arready");
    if (aw_wait && (!vif.awvalid || vif.awid != aw_id_q || vif.awaddr != aw_addr_q ||
                    vif.awlen != aw_len_q || vif.awsize != aw_size_q || vif.awburst != aw_burst_q))
      tb_fail("AW changed or dropped while waiting for awready");
    if (w_wait && (!vif.wvalid || vif.wdata != w_data_q || vif.wlast != w_last_q ||
                   vif.wstrb != w_strb_q))
      tb_fail("W changed or dropped while waiting for wready");

    // ready must stay up while anything is outstanding
    if (reads_out > 0 && vif.rready !== 1'b1)
      tb_fail($sformatf("rready low with %0d reads outstanding", reads_out));
    if (writes_out > 0 && vif.bready !== 1'b1)
      tb_fail($sformatf("bready low with %0d writes outstanding", writes_out));

    if (vif.wvalid && aw_q.size() == 0 && !aw_hs)
      tb_fail("W valid before its AW handshake");

    // read data, to the oldest burst of its ID
    if (r_hs) begin
      int index = oldest_read(vif.rid);
      if (index < 0 || vif.rid != r_drv_id) begin
        tb_fail($sformatf("R beat of ID %0d that the memory did not drive", vif.rid));
      end else begin
        if (r_last_id >= 0 && int'(vif.rid) != r_last_id && oldest_read(4'(r_last_id)) >= 0 &&
            rd_q[oldest_read(4'(r_last_id))].beat > 0)
          r_interleaved++;
        if (r_hold_beat && rd_q[index].addr + 40'(32 * rd_q[index].beat) == r_hold_addr) begin
          r_hold_beat = 1'b0;
          last_r_hold_cycle = ctl.cycle;
        end
        rd_q[index].beat++;
        r_beats++;
        if (vif.rid == AXI_ID_HINT) hint_r_beats++;
        r_gap_taken = 1'b0;
        if (vif.rresp != 2'b00) rd_errors_sent++;
        rd_beats_since_arm++;
        r_last_id = vif.rid;
        if (vif.rlast) begin
          if (index > 0) r_overtaken++;
          rd_q.delete(index);
          reads_out--;
        end
      end
      r_drv = 1'b0;
    end

    // read address
    if (ar_hs) begin
      axi_burst_t burst;
      check_addr("AR", vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst,
                 vif.arlock, vif.arcache, vif.arprot);
      if (vif.arid == AXI_ID_SCENE) begin
        if (vif.arlen != 8'd15 || vif.araddr[8:0] != 0)
          tb_fail($sformatf("scene read %s len %0d, expected 16 beats at 512-byte alignment",
                            hex40(vif.araddr), vif.arlen));
      end else if (vif.arid == AXI_ID_DESC) begin
        if (vif.arlen != 8'(DESC_BEATS - 1) || vif.araddr[7:0] != 0)
          tb_fail($sformatf("descriptor read %s len %0d, expected %0d beats at 256-byte alignment",
                            hex40(vif.araddr), vif.arlen, DESC_BEATS));
      end else if (vif.arid == AXI_ID_HINT) begin
        if (vif.arlen > 8'd5)
          tb_fail($sformatf("hint read %s len %0d, at most 6 beats", hex40(vif.araddr), vif.arlen));
        if (!in_windows(hint_read_lo, hint_read_hi, vif.araddr, 32 * (int'(vif.arlen) + 1)))
          tb_fail($sformatf("hint read %s len %0d outside the hint surface of the frame", hex40(vif.araddr),
                            vif.arlen));
      end else begin
        tb_fail($sformatf("AR with ID %0d, only the descriptor reader, the scene loader and the hint reader read",
                          vif.arid));
      end
      foreach (rd_q[i])
        if (rd_q[i].id != vif.arid) begin
          ar_beside_other_id++;
          break;
        end
      read_log.push_back('{vif.arid, vif.araddr, int'(vif.arlen), ctl.cycle});
      burst.id   = vif.arid;
      burst.addr = vif.araddr;
      burst.len  = vif.arlen;
      burst.beat = 0;
      burst.due  = cyc + pick_range(r_lat_min, r_lat_max);
      burst.err_resp = 2'b00;
      burst.err_beat = -1;
      if (vif.arid == AXI_ID_HINT) begin
        if (hint_rd_resp_at.exists(hint_ar_since_arm)) begin
          burst.err_resp = hint_rd_resp_at[hint_ar_since_arm];
          if (hint_rd_beat_at.exists(hint_ar_since_arm)) burst.err_beat = hint_rd_beat_at[hint_ar_since_arm];
          hint_rd_err_log.push_back('{vif.arid, vif.araddr, int'(vif.arlen), ctl.cycle});
        end
        hint_ar_since_arm++;
        hint_ar_count++;
      end
      rd_q.push_back(burst);
      reads_out++;
      ar_count++;
      if (reads_out > max_reads_out) max_reads_out = reads_out;
      if (reads_out > AXI_MAX_READS) tb_fail($sformatf("%0d reads outstanding", reads_out));
    end

    // write address
    if (aw_hs) begin
      axi_burst_t burst;
      axi_write_log_t entry;
      check_addr("AW", vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst,
                 vif.awlock, vif.awcache, vif.awprot);
      if (vif.awid != AXI_ID_PIXEL) tb_fail($sformatf("AW with ID %0d, only the writeback writes", vif.awid));
      if (vif.awlen == 8'd0) begin
        if (!in_windows(hint_write_lo, hint_write_hi, vif.awaddr, 32))
          tb_fail($sformatf("hint write %s outside the hint surface of the frame", hex40(vif.awaddr)));
      end else if (!((vif.awlen == 8'd63 && vif.awaddr[10:0] == 0) || (vif.awlen == 8'd15 && vif.awaddr[8:0] == 0)))
        tb_fail($sformatf("pixel write %s len %0d is neither a color, a depth nor a hint tile",
                          hex40(vif.awaddr), vif.awlen));
      if (guard_on && !guarded(vif.awaddr, 32 * (int'(vif.awlen) + 1)))
        guard_fail($sformatf("write burst %s len %0d outside the image surfaces", hex40(vif.awaddr), vif.awlen));
      burst.id   = vif.awid;
      burst.addr = vif.awaddr;
      burst.len  = vif.awlen;
      burst.beat = 0;
      burst.due  = 0;
      burst.err_resp = 2'b00;
      burst.err_beat = -1;
      if (vif.awlen == 8'd0) begin
        if (hint_wr_resp_at.exists(hint_aw_since_arm)) begin
          burst.err_resp = hint_wr_resp_at[hint_aw_since_arm];
          hint_wr_err_log.push_back('{vif.awaddr, 0, ctl.cycle});
        end
        hint_aw_since_arm++;
        hint_aw_count++;
      end
      aw_q.push_back(burst);
      entry.addr = vif.awaddr;
      entry.len  = vif.awlen;
      entry.cycle = ctl.cycle;
      write_log.push_back(entry);
      writes_out++;
      aw_count++;
      if (writes_out > max_writes_out) max_writes_out = writes_out;
      if (writes_out > AXI_MAX_WRITES) tb_fail($sformatf("%0d writes outstanding", writes_out));
    end

    // write data, after the AW of the same edge is queued
    if (w_hs && aw_q.size() > 0) begin
      bit [39:0] addr = aw_q[0].addr + 40'(32 * aw_q[0].beat);
      bit [34:0] key = addr[39:5];
      bit last_expected = (aw_q[0].beat == aw_q[0].len);
      if (vif.wstrb != '1) tb_fail($sformatf("wstrb 0x%08h at %s", vif.wstrb, hex40(addr)));
      if (vif.wlast != last_expected)
        tb_fail($sformatf("wlast %0b at beat %0d of a %0d-beat burst at %s",
                          vif.wlast, aw_q[0].beat, aw_q[0].len + 1, hex40(aw_q[0].addr)));
      mem[key] = vif.wdata;
      if (guard_on && beat_writes.exists(key)) guard_fail($sformatf("beat %s written a second time", hex40(addr)));
      if (beat_writes.exists(key)) beat_writes[key]++;
      else beat_writes[key] = 1;
      w_beats++;
      aw_q[0].beat++;
      if (last_expected) begin
        axi_bresp_t resp;
        resp.id   = aw_q[0].id;
        resp.resp = range_resp(1'b1, aw_q[0].addr);
        if (wr_err_resp.exists(b_since_arm)) resp.resp = 2'b10;
        if (wr_resp_at.exists(b_since_arm)) resp.resp = wr_resp_at[b_since_arm];
        if (aw_q[0].err_resp != 2'b00) resp.resp = aw_q[0].err_resp;
        resp.addr = aw_q[0].addr;
        resp.due  = cyc + pick_range(b_lat_min, b_lat_max);
        b_since_arm++;
        b_q.push_back(resp);
        void'(aw_q.pop_front());
      end
    end

    // write response
    if (b_hs && b_q.size() > 0) begin
      if (b_q[0].resp != 2'b00) wr_errors_sent++;
      b_log.push_back('{b_q[0].addr, b_q[0].resp, ctl.cycle});
      last_b_cycle = ctl.cycle;
      void'(b_q.pop_front());
      writes_out--;
      b_count++;
      b_drv = 1'b0;
    end

    ar_wait    = vif.arvalid && !vif.arready;
    ar_id_q    = vif.arid;
    ar_addr_q  = vif.araddr;
    ar_len_q   = vif.arlen;
    ar_size_q  = vif.arsize;
    ar_burst_q = vif.arburst;
    aw_wait    = vif.awvalid && !vif.awready;
    aw_id_q    = vif.awid;
    aw_addr_q  = vif.awaddr;
    aw_len_q   = vif.awlen;
    aw_size_q  = vif.awsize;
    aw_burst_q = vif.awburst;
    w_wait     = vif.wvalid && !vif.wready;
    w_data_q   = vif.wdata;
    w_last_q   = vif.wlast;
    w_strb_q   = vif.wstrb;
  endtask

  function automatic int oldest_read(bit [3:0] id);
    foreach (rd_q[i]) if (rd_q[i].id == id) return i;
    return -1;
  endfunction

  // Choose the burst that sends the next read beat, or -1 for a gap. Only the
  // oldest burst of each ID may send, so one ID's data stays in order.
  function automatic bit held_beat(int index);
    return r_hold_beat && rd_q[index].addr + 40'(32 * rd_q[index].beat) == r_hold_addr;
  endfunction

  function automatic int pick_read();
    int ready[$];
    int pick = -1;
    if (r_hold_beat && ctl.cycle == r_release_at)
      foreach (rd_q[i])
        if (rd_q[i].due <= cyc + 1 && oldest_read(rd_q[i].id) == i && held_beat(i)) return i;
    if (!chance(r_valid_pct)) return -1;
    foreach (rd_q[i])
      if (rd_q[i].due <= cyc + 1 && int'(rd_q[i].id) != r_hold_id && oldest_read(rd_q[i].id) == i && !held_beat(i))
        ready.push_back(i);
    if (ready.size() == 0) return -1;

    // mostly stay on a burst that has started
    foreach (ready[k])
      if (pick < 0 && int'(rd_q[ready[k]].id) == r_last_id && rd_q[ready[k]].beat > 0 && !chance(r_switch_pct))
        pick = ready[k];
    if (pick < 0) pick = ready[$urandom_range(ready.size() - 1, 0)];

    if (r_pace_gap > 0 && !r_gap_taken && rd_q[pick].beat > 0 && rd_q[pick].beat % r_pace_gap == 0) begin
      r_gap_taken = 1'b1;
      return -1;
    end
    return pick;
  endfunction

  function automatic void check_addr(string ch, bit [3:0] id, bit [39:0] addr, bit [7:0] len,
                                     bit [2:0] size, bit [1:0] burst, bit lock, bit [3:0] cache,
                                     bit [2:0] prot);
    longint unsigned last_byte = longint'(addr[11:0]) + 32 * (longint'(len) + 1);
    if (size != 3'd5) tb_fail($sformatf("%s size %0d at %s", ch, size, hex40(addr)));
    if (burst != 2'd1) tb_fail($sformatf("%s burst type %0d at %s", ch, burst, hex40(addr)));
    if (lock != 0 || cache != 0 || prot != 0)
      tb_fail($sformatf("%s lock %0d cache %0d prot %0d at %s", ch, lock, cache, prot, hex40(addr)));
    if (addr[4:0] != 0) tb_fail($sformatf("%s address %s not beat aligned", ch, hex40(addr)));
    if (last_byte > 4096) tb_fail($sformatf("%s burst at %s len %0d crosses 4 KiB", ch, hex40(addr), len));
  endfunction

  function automatic void report_overlap();
    $display("AXI reads: %0d bursts, %0d issued while a read of another ID was outstanding, %0d beats interleaved, %0d bursts overtaken",
             ar_count, ar_beside_other_id, r_interleaved, r_overtaken);
    if (hint_ar_count > 0 || hint_aw_count > 0)
      $display("AXI hints: %0d read bursts of %0d beats, %0d write bursts", hint_ar_count, hint_r_beats, hint_aw_count);
  endfunction

  task automatic run();
    drive_idle();
    forever begin
      @(negedge vif.clk);
      drive();
      #(SAMPLE_DELAY);
      sample();
    end
  endtask

endclass
