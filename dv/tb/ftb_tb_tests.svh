typedef struct {
  bit [11:0] addr;
  bit [31:0] reset_value;
  bit [31:0] mask;
} reg_spec_t;

// coarse grid, fine grid and feature tables, 512 bytes a burst
localparam int unsigned LOAD_BURSTS = (512 + 32 * 1024 + 1024 * 1024) / 512;

typedef class ftb_int8_tests;

class ftb_tests;

  ftb_env env;

  function new(ftb_env env);
    this.env = env;
  endfunction

  // case folder from a plusarg, loaded or failed
  function automatic case_data get_case(string plusarg);
    case_data c = new();
    string dir;
    if (!$value$plusargs({plusarg, "=%s"}, dir)) begin
      tb_fail($sformatf("+%s=DIR not given", plusarg));
      return null;
    end
    if (!c.load(dir)) return null;
    return c;
  endfunction

  task automatic run(string name);
    env.test_name = name;
    $display("test %s", name);
    env.reset_block(8);
    env.wait_reset_done();
    case (name)
      "reg_access":      test_reg_access();
      "frame_small":     test_frame_small();
      "frame_content":   test_frame_content("content");
      "frame_content_b": test_frame_content("content_b");
      "lane_walk":       test_lane_walk();
      "frame_orders":    test_frame_orders();
      "frame_miss":      test_frame_miss();
      "frame_empty":     test_frame_empty();
      "frame_onebrick":  test_frame_onebrick();
      "frame_sparse":    test_frame_sparse();
      "frame_specials":  test_frame_one("CASE", 0);
      "frame_segments":  test_frame_one("CASE", 0);
      "frame_policy":    test_frame_policy();
      "term_first":      test_term("first");
      "term_middle":     test_term("middle");
      "term_last":       test_term("last");
      "term_inf":        test_term("inf");
      "term_nan":        test_term("nan");
      "term_thresh":     test_term_thresh();
      "reset_dead":      test_reset_dead();
      "frame_axis":      test_frame_pair("CASE", "CASE_B");
      "origin_range":    test_origin_range();
      "reset_frame":     test_reset_frame();
      "reset_load":      test_reset_load();
      "reset_in_write":  test_reset_in_write();
      "err_axi_read":    test_err_axi_read();
      "err_axi_write":   test_err_axi_write();
      "err_mlp_tag":     test_err_mlp_tag();
      "err_no_scene":    test_err_no_scene();
      "load_busy":       test_load_busy();
      "start_busy":      test_start_busy();
      "late_bresp":      test_late_bresp();
      "mlp_fixed256":    test_mlp_fixed256();
      "mlp_latency_one": test_mlp_latency_one();
      "load_after_done": test_load_after_done();
      "load_pending_requests": test_load_pending_requests();
      "bin_stall":       test_bin_stall();
      default: begin
        ftb_int8_tests others = new(env);
        bit known;
        others.dispatch(name, known);
        if (!known) tb_fail($sformatf("unknown test %s", name));
      end
    endcase
    env.cycles(10);
    env.finish();
  endtask

  // registers

  // ID from the register table, not from the package
  localparam bit [31:0] BLOCK_ID = 32'h4654_4205;

  // read-write registers with their reset values and writable bits, without
  // DQ_CTRL to keep the queue disabled and without the ring indices, whose
  // writes are checked against DQ_SIZE
  function automatic void reg_table(ref reg_spec_t regs[$]);
    regs.delete();
    regs.push_back('{REG_IRQ_ENABLE,    32'h0,        32'h0000_FFFF});
    regs.push_back('{REG_HINT_CTRL,     32'h0000_0010, 32'h007F_0773});
    regs.push_back('{REG_MARGIN,        32'h0000_8000, 32'h00FF_FFFF});
    regs.push_back('{REG_ALPHA_FLOOR,   32'h0,        32'h003F_FFFF});
    regs.push_back('{REG_SCENE_BASE_LO, 32'h0,        32'hFFFF_F000});
    regs.push_back('{REG_SCENE_BASE_HI, 32'h0,        32'h0000_00FF});
    regs.push_back('{REG_RGBA_BASE_LO,  32'h0,        32'hFFFF_F000});
    regs.push_back('{REG_RGBA_BASE_HI,  32'h0,        32'h0000_00FF});
    regs.push_back('{REG_DEPTH_BASE_LO, 32'h0,        32'hFFFF_F000});
    regs.push_back('{REG_DEPTH_BASE_HI, 32'h0,        32'h0000_00FF});
    regs.push_back('{REG_HINT_BASE_LO,  32'h0,        32'hFFFF_F000});
    regs.push_back('{REG_HINT_BASE_HI,  32'h0,        32'h0000_00FF});
    regs.push_back('{REG_IMG_TILES,     32'h0101,     32'h0000_FFFF});
    regs.push_back('{REG_PRINCIPAL,     32'h0,        32'hFFFF_FFFF});
    regs.push_back('{REG_INV_FX,        32'h0,        32'h00FF_FFFF});
    regs.push_back('{REG_INV_FY,        32'h0,        32'h00FF_FFFF});
    for (int i = 0; i < 12; i++)
      regs.push_back('{REG_POSE_BASE + 12'(4 * i), (i % 4 == i / 4) ? 32'h0040_0000 : 32'h0, 32'h00FF_FFFF});
    regs.push_back('{REG_DT,            32'h0000_0800, 32'h00FF_FFFF});
    regs.push_back('{REG_SEG_TABLE0,    32'h1357_8882, 32'hFFFF_FFFF});
    regs.push_back('{REG_T_THRESH,      32'h0000_0347, 32'h00FF_FFFF});
    regs.push_back('{REG_DEPTH_SCALE,   32'h0000_0800, 32'h0000_FFFF});
    regs.push_back('{REG_BG_RG,         32'h0,        32'hFFFF_FFFF});
    regs.push_back('{REG_BG_B,          32'h0,        32'h0000_FFFF});
    regs.push_back('{REG_SEG_TABLE1,    32'h8642_8318, 32'hFFFF_FFFF});
    regs.push_back('{REG_CONTACT,       32'h0000_0007, 32'hFFFF_007F});
    regs.push_back('{REG_HASH_K0,       32'h0000_0001, 32'hFFFF_FFFF});
    regs.push_back('{REG_HASH_K1,       32'h9E37_79B1, 32'hFFFF_FFFF});
    regs.push_back('{REG_HASH_K2,       32'h3002_5795, 32'hFFFF_FFFF});
    regs.push_back('{REG_PREV_HINT_BASE_LO, 32'h0,    32'hFFFF_F000});
    regs.push_back('{REG_PREV_HINT_BASE_HI, 32'h0,    32'h0000_00FF});
    regs.push_back('{REG_FOV_CTRL,      32'h0,        32'h0000_0001});
    regs.push_back('{REG_FOV_GAZE,      32'h0,        32'hFFFF_FFFF});
    regs.push_back('{REG_FOV_RADII,     32'h0,        32'hFFFF_FFFF});
    for (int l = 0; l < 16; l++)
      regs.push_back('{REG_LEVEL_BASE + 12'(4 * l), level_reset_value(l), 32'hFFFF_8FFF});
    regs.push_back('{REG_DQ_BASE_LO,    32'h0,        32'hFFFF_FF00});
    regs.push_back('{REG_DQ_BASE_HI,    32'h0,        32'h0000_00FF});
  endfunction

  // LEVEL[l] after reset: the resolution, DENSE on levels 0 and 1, INT8 clear and a scale of 1.0
  function automatic bit [31:0] level_reset_value(int unsigned l);
    bit [11:0] level_reset[16] = '{16, 22, 30, 42, 58, 80, 111, 153, 212, 294, 406, 561, 776, 1072, 1482, 2048};
    return {15'h3C00, (l < 2) ? 1'b1 : 1'b0, 1'b0, 3'd0, level_reset[l]};
  endfunction

  // every counter register: the frame counters, the encoder causes and the marcher lane blocks
  function automatic void perf_addresses(ref bit [11:0] addrs[$]);
    addrs.delete();
    for (bit [11:0] a = REG_PERF_CYCLES; a <= REG_PERF_MAIN; a += 4) addrs.push_back(a);
    for (int lane = 0; lane < NUM_LANES; lane++)
      foreach (LANE_FIELD_NAMES[i]) addrs.push_back(REG_PERF_LANE_BASE + 12'(PERF_LANE_STRIDE * lane + 4 * i));
  endfunction

  function automatic bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  task automatic read_all(ref reg_spec_t regs[$], ref bit [31:0] values[$]);
    values.delete();
    foreach (regs[i]) begin
      bit [31:0] value;
      env.apb.read(regs[i].addr, value);
      values.push_back(value);
    end
  endtask

  task automatic test_reg_access();
    reg_spec_t regs[$];
    bit [31:0] shadow[$], regs_before[$], regs_after[$];
    bit [31:0] data, status;
    bit err;
    bit [11:0] bad_addr[$];
    bit [11:0] read_only[$];
    bit [11:0] counters[$];

    reg_table(regs);
    perf_addresses(counters);

    // reset values
    env.apb.read_expect(REG_ID, BLOCK_ID, '1, "ID");
    env.apb.read_expect(REG_CTRL, 32'h0, '1, "CTRL reads zero");
    env.apb.read_expect(REG_STATUS, 32'h8, '1, "STATUS after reset");
    env.apb.read_expect(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after reset");
    env.apb.read_expect(REG_HINT_STATUS, 32'h0, '1, "HINT_STATUS after reset");
    env.apb.read_expect(REG_DQ_CTRL, 32'h0, '1, "DQ_CTRL after reset");
    env.apb.read_expect(REG_DQ_SIZE, 32'h0, '1, "DQ_SIZE after reset");
    env.apb.read_expect(REG_DQ_PROD, 32'h0, '1, "DQ_PROD after reset");
    env.apb.read_expect(REG_DQ_CONS, 32'h0, '1, "DQ_CONS after reset");
    foreach (regs[i]) env.apb.read_expect(regs[i].addr, regs[i].reset_value, '1, "reset value");
    foreach (counters[i]) env.apb.read_expect(counters[i], 32'h0, '1, $sformatf("PERF 0x%03h after reset", counters[i]));

    // read-write with random data and strobes, reserved bits read zero
    foreach (regs[i]) shadow.push_back(regs[i].reset_value);
    for (int pass = 0; pass < 4; pass++) begin
      foreach (regs[i]) begin
        bit [31:0] value = $urandom();
        bit [3:0] strb = (pass == 0) ? 4'hF : 4'($urandom());
        bit [31:0] keep = strobe_mask(strb) & regs[i].mask;
        if (regs[i].addr == REG_IRQ_ENABLE) value = 0;
        env.apb.write(regs[i].addr, value, strb);
        shadow[i] = (shadow[i] & ~keep) | (value & keep);
      end
      foreach (regs[i])
        env.apb.read_expect(regs[i].addr, shadow[i], '1, $sformatf("read back, pass %0d", pass));
    end

    // IRQ_ENABLE keeps 16 bits, and no status bit can be set by software
    env.apb.write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    env.apb.read_expect(REG_IRQ_ENABLE, 32'h0000_FFFF, '1, "IRQ_ENABLE written with ones");
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    env.apb.write(REG_HINT_STATUS, 32'hFFFF_FFFF);
    env.cycles(2);
    if (env.ctl.irq !== 1'b0) tb_fail("irq_o high with IRQ_STATUS clear");
    env.apb.write(REG_IRQ_ENABLE, 32'h0);
    env.apb.read_expect(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS written with ones");
    env.apb.read_expect(REG_HINT_STATUS, 32'h0, '1, "HINT_STATUS written with ones");

    // PSLVERR cases, nothing may change
    bad_addr = '{12'h170, 12'h174, 12'h17C, 12'h19C, 12'h1FC, 12'h218, 12'h21C, 12'h280, 12'h800, 12'hFFC,
                 12'h001, 12'h002, 12'h003, 12'h015, 12'h01A, 12'h021, 12'h03B, 12'h042, 12'h0AD, 12'h0BE,
                 12'h0C3, 12'h101, 12'h099, 12'h162, 12'h181, 12'h196, 12'h199, 12'h0B1, 12'h0B6, 12'h15A};
    read_only = '{REG_ID, REG_STATUS};
    foreach (counters[i]) read_only.push_back(counters[i]);
    read_all(regs, regs_before);
    foreach (bad_addr[i]) begin
      env.apb.xfer(1'b1, bad_addr[i], 32'hFFFF_FFFF, 4'hF, data, err);
      if (!err) tb_fail($sformatf("write to unmapped or unaligned 0x%03h completed without PSLVERR", bad_addr[i]));
      env.apb.xfer(1'b0, bad_addr[i], 0, 4'h0, data, err);
      if (!err) tb_fail($sformatf("read of unmapped or unaligned 0x%03h completed without PSLVERR", bad_addr[i]));
    end
    // an unaligned CTRL write must not act
    env.apb.xfer(1'b1, REG_CTRL + 12'd1, 32'h3, 4'hF, data, err);
    if (!err) tb_fail("unaligned CTRL write completed without PSLVERR");
    foreach (read_only[i]) begin
      env.apb.xfer(1'b1, read_only[i], 32'hFFFF_FFFF, 4'hF, data, err);
      if (!err) tb_fail($sformatf("write to read-only 0x%03h completed without PSLVERR", read_only[i]));
    end
    read_all(regs, regs_after);
    foreach (regs[i])
      if (regs_before[i] != regs_after[i])
        tb_fail($sformatf("register 0x%03h changed from 0x%08h to 0x%08h by a refused access",
                          regs[i].addr, regs_before[i], regs_after[i]));
    env.apb.read_expect(REG_ID, BLOCK_ID, '1, "ID after refused write");
    env.apb.read_expect(REG_STATUS, 32'h8, '1, "STATUS after refused accesses");
    env.apb.read_expect(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after refused accesses");
    env.apb.read_expect(REG_HINT_STATUS, 32'h0, '1, "HINT_STATUS after refused accesses");

    // CTRL with its strobe off requests nothing, with it on the frame start is refused
    env.apb.write(REG_CTRL, 32'h1, 4'hE);
    env.cycles(4);
    env.apb.read_expect(REG_IRQ_STATUS, 32'h0, '1, "CTRL write without strobe 0");
    env.apb.write(REG_CTRL, 32'h1);
    env.cycles(4);
    env.apb.read_expect(REG_IRQ_STATUS, irq_bit(IRQ_ERR_NO_SCENE), '1, "frame start without a scene");

    // irq follows enable, W1C honours strobes and zeros
    if (env.ctl.irq !== 1'b0) tb_fail("irq_o high with IRQ_ENABLE clear");
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_ERR_NO_SCENE));
    env.cycles(2);
    if (env.ctl.irq !== 1'b1) tb_fail("irq_o low with ERR_NO_SCENE enabled and set");
    env.apb.write(REG_IRQ_ENABLE, IRQ_ALL & ~irq_bit(IRQ_ERR_NO_SCENE));
    env.cycles(2);
    if (env.ctl.irq !== 1'b0) tb_fail("irq_o high with ERR_NO_SCENE masked");
    env.apb.write(REG_IRQ_STATUS, 32'h0);
    env.apb.read_expect(REG_IRQ_STATUS, irq_bit(IRQ_ERR_NO_SCENE), '1, "W1C of zero");
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'hE);
    env.apb.read_expect(REG_IRQ_STATUS, irq_bit(IRQ_ERR_NO_SCENE), '1, "W1C with strobe 0 off");
    env.apb.write(REG_IRQ_STATUS, irq_bit(IRQ_ERR_NO_SCENE));
    env.apb.read_expect(REG_IRQ_STATUS, 32'h0, '1, "W1C");

    // no scene is flagged ahead of a bad origin, a bad INT8 scale and overlapping hint surfaces
    env.apb.write(REG_POSE_BASE + 12'h0C, 32'h0080_0000);
    env.apb.write(REG_LEVEL_BASE + 12'h14, {5'd0, 10'h155, 1'b0, 1'b1, 3'd0, 12'd80});
    env.apb.write(REG_LEVEL_BASE + 12'h18, {5'd31, 10'h000, 1'b0, 1'b1, 3'd0, 12'd111});
    env.apb.write(REG_IMG_TILES, 32'h0000_0101);
    env.apb.write(REG_HINT_CTRL, 32'h0000_0013);
    env.apb.write(REG_HINT_BASE_LO, 32'h0012_3000);
    env.apb.write(REG_HINT_BASE_HI, 32'h0000_0004);
    env.apb.write(REG_PREV_HINT_BASE_LO, 32'h0012_3000);
    env.apb.write(REG_PREV_HINT_BASE_HI, 32'h0000_0004);
    env.apb.write(REG_CTRL, 32'h1);
    env.cycles(4);
    env.apb.read_expect(REG_IRQ_STATUS, irq_bit(IRQ_ERR_NO_SCENE), '1, "no scene ahead of origin, scale and hint overlap");
    env.apb.write(REG_IRQ_STATUS, IRQ_ALL);
    env.apb.write(REG_IRQ_ENABLE, 0);

    check_queue_registers();

    // STATUS never moved and nothing reached AXI or the MLP
    env.read_status(status);
    if (status != 32'h8) tb_fail($sformatf("STATUS 0x%02h at the end", status));
    if (env.axi.ar_count || env.axi.aw_count || env.mlp.handshakes)
      tb_fail("register accesses caused bus or MLP traffic");
  endtask

  // DQ_BASE, DQ_SIZE and DQ_CONS are locked while the queue runs, DQ_PROD never.
  // An empty ring (DQ_PROD = DQ_CONS) keeps the running queue from fetching.
  task automatic check_queue_registers();
    bit [11:0] locked[4] = '{REG_DQ_BASE_LO, REG_DQ_BASE_HI, REG_DQ_CONS, REG_DQ_SIZE};
    bit [31:0] written[4];
    bit [31:0] data, status;
    bit err;
    int unsigned reads = env.axi.ar_count;

    env.apb.write(REG_DQ_BASE_LO, 32'h1234_5600);
    env.apb.write(REG_DQ_BASE_HI, 32'h0000_0042);
    env.apb.write(REG_DQ_SIZE, 32'h0000_0007);
    env.apb.write(REG_DQ_CONS, 32'h0000_0005);
    env.apb.write(REG_DQ_PROD, 32'h0000_0005);
    foreach (locked[i]) env.apb.read(locked[i], written[i]);
    if (written[0] != 32'h1234_5600 || written[1] != 32'h42 || written[2] != 32'h5 || written[3] != 32'h7)
      tb_fail($sformatf("queue registers read 0x%08h 0x%02h 0x%02h 0x%02h with the queue disabled",
                        written[0], written[1], written[2], written[3]));

    // ring indices never exceed DQ_SIZE, checked on the value left after the strobes
    env.apb.xfer(1'b1, REG_DQ_PROD, 32'h8, 4'hF, data, err);
    if (!err) tb_fail("DQ_PROD above DQ_SIZE completed without PSLVERR");
    env.apb.xfer(1'b1, REG_DQ_CONS, 32'h8, 4'hF, data, err);
    if (!err) tb_fail("DQ_CONS above DQ_SIZE completed without PSLVERR");
    env.apb.xfer(1'b1, REG_DQ_SIZE, 32'h4, 4'hF, data, err);
    if (!err) tb_fail("DQ_SIZE below DQ_PROD and DQ_CONS completed without PSLVERR");
    env.apb.xfer(1'b1, REG_DQ_SIZE, 32'h104, 4'h2, data, err);
    if (err) tb_fail("DQ_SIZE write without byte 0 refused");
    env.apb.read_expect(REG_DQ_PROD, 32'h5, '1, "DQ_PROD after refused writes");
    env.apb.read_expect(REG_DQ_CONS, 32'h5, '1, "DQ_CONS after refused writes");
    env.apb.read_expect(REG_DQ_SIZE, 32'h7, '1, "DQ_SIZE after refused writes");
    env.apb.xfer(1'b1, REG_DQ_PROD, 32'h7, 4'hF, data, err);
    if (err) tb_fail("DQ_PROD equal to DQ_SIZE refused");
    env.apb.write(REG_DQ_PROD, 32'h5);

    // FORMAT alone leaves the queue stopped, and byte 0 holds both fields
    env.apb.write(REG_DQ_CTRL, 32'hFFFF_FFF2);
    env.apb.read_expect(REG_DQ_CTRL, 32'h2, '1, "DQ_CTRL.FORMAT 1 alone");
    env.cycles(4);
    env.apb.read_expect(REG_STATUS, 32'h8, '1, "STATUS with DQ_CTRL.FORMAT alone");
    env.apb.write(REG_DQ_CTRL, 32'hFFFF_FF05, 4'hE);
    env.apb.read_expect(REG_DQ_CTRL, 32'h2, '1, "DQ_CTRL written without strobe 0");
    env.apb.write(REG_DQ_CTRL, 32'hFFFF_FFF4);
    env.apb.read_expect(REG_DQ_CTRL, 32'h4, '1, "DQ_CTRL.FORMAT 2 alone");
    env.cycles(4);
    env.apb.read_expect(REG_STATUS, 32'h8, '1, "STATUS with DQ_CTRL.FORMAT 2 alone");

    // FORMAT 3 to 7 are taken like the others
    for (int format = 3; format <= 7; format++) begin
      env.apb.xfer(1'b1, REG_DQ_CTRL, 32'hFFFF_FFF0 | 32'(2 * format), 4'hF, data, err);
      if (err) tb_fail($sformatf("DQ_CTRL.FORMAT %0d refused", format));
      env.apb.read_expect(REG_DQ_CTRL, 32'(2 * format), '1, $sformatf("DQ_CTRL.FORMAT %0d alone", format));
      env.cycles(4);
      env.apb.read_expect(REG_STATUS, 32'h8, '1, $sformatf("STATUS with DQ_CTRL.FORMAT %0d alone", format));
    end
    env.apb.write(REG_DQ_CTRL, 32'h0);
    env.apb.read_expect(REG_DQ_CTRL, 32'h0, '1, "DQ_CTRL cleared");
    env.apb.write(REG_DQ_CTRL, 32'hFFFF_FFF3);
    env.apb.read_expect(REG_DQ_CTRL, 32'h3, '1, "DQ_CTRL reserved bits");
    env.cycles(4);
    env.read_status(status);
    if (status != 32'h28)
      tb_fail($sformatf("STATUS 0x%02h with the queue enabled and empty, expected 0x28", status));
    env.apb.xfer(1'b1, REG_DQ_CTRL, 32'hFFFF_FFFF, 4'hF, data, err);
    if (err) tb_fail("DQ_CTRL.FORMAT 7 with ENABLE refused while the queue runs");
    env.apb.read_expect(REG_DQ_CTRL, 32'hF, '1, "DQ_CTRL.FORMAT 7 written while the queue runs");
    env.cycles(4);
    env.apb.read_expect(REG_STATUS, 32'h28, '1, "STATUS after FORMAT 7 was written while the queue runs");
    foreach (locked[i]) begin
      env.apb.xfer(1'b1, locked[i], ~written[i], 4'hF, data, err);
      if (!err) tb_fail($sformatf("write to 0x%03h completed without PSLVERR while the queue runs", locked[i]));
      env.apb.read_expect(locked[i], written[i], '1, "locked queue register after a refused write");
    end
    env.apb.xfer(1'b1, REG_DQ_PROD, 32'h5, 4'hF, data, err);
    if (err) tb_fail("DQ_PROD write refused while the queue runs");

    // CTRL requests are refused ahead of every other check
    env.apb.write(REG_CTRL, 32'h1);
    env.cycles(4);
    env.expect_irq(irq_bit(IRQ_ERR_QUEUE_BUSY), "frame start with the queue enabled");
    env.apb.write(REG_CTRL, 32'h2);
    env.cycles(4);
    env.expect_irq(irq_bit(IRQ_ERR_QUEUE_BUSY), "scene load with the queue enabled");
    env.read_status(status);
    if (status != 32'h28) tb_fail($sformatf("STATUS 0x%02h after refused CTRL requests", status));

    env.apb.write(REG_DQ_CTRL, 32'h0);
    env.cycles(4);
    env.read_status(status);
    if (status != 32'h8) tb_fail($sformatf("STATUS 0x%02h with the queue disabled again", status));
    env.apb.write(REG_DQ_PROD, 32'h0);
    foreach (locked[i]) begin
      env.apb.xfer(1'b1, locked[i], 32'h0, 4'hF, data, err);
      if (err) tb_fail($sformatf("write to 0x%03h refused with the queue disabled", locked[i]));
      env.apb.read_expect(locked[i], 32'h0, '1, "queue register written with the queue disabled");
    end
    if (env.axi.ar_count != reads) tb_fail("the empty queue read memory");
  endtask

  // frames

  task automatic test_frame_one(string plusarg, longint unsigned timeout);
    case_data c = get_case(plusarg);
    if (c == null) return;
    env.prepare(c);
    env.render(c, {env.test_name, " frame"}, timeout);
  endtask

  task automatic test_frame_pair(string first, string second);
    case_data a = get_case(first);
    case_data b = get_case(second);
    if (a == null || b == null) return;
    env.prepare(a);
    env.render(a, {env.test_name, " frame ", first});
    env.prepare(b);
    env.render(b, {env.test_name, " frame ", second});
  endtask

  task automatic test_frame_small();
    case_data c = get_case("CASE");
    if (c == null) return;
    env.prepare(c);
    env.render(c, "small frame");
    env.metric("small_enc_issue_fraction", env.ratio(env.perf["enc_issue"], env.perf["enc_window"]));
    env.metric("small_rays_per_cycle", env.ratio(env.perf["rays"], env.perf["cycles"]));
    env.metric("small_mlp_issue_per_cycle", env.ratio(env.perf["issued"], env.perf["cycles"]));
  endtask

  // segment, slot and bin figures of the last frame
  task automatic pipeline_metrics(string prefix);
    longint unsigned closed = longint'(env.perf["bins_full"]) + env.perf["bins_aged"] + env.perf["bins_early"];
    env.metric({prefix, "_squash_fraction"}, env.ratio(env.perf["squashed"], env.perf["emitted"]));
    env.metric({prefix, "_slots_peak"}, real'(env.perf["slots_peak"]));
    env.metric({prefix, "_slots_mean"}, env.ratio(env.perf["slot_cycles"], env.perf["cycles"]));
    env.metric({prefix, "_segment_mean_length"}, env.ratio(env.perf["emitted"], env.perf["segments"]));
    env.metric({prefix, "_bins_full"}, real'(env.perf["bins_full"]));
    env.metric({prefix, "_bins_aged"}, real'(env.perf["bins_aged"]));
    env.metric({prefix, "_bins_early"}, real'(env.perf["bins_early"]));
    env.metric({prefix, "_bin_peak"}, real'(env.perf["bin_peak"]));
    env.metric({prefix, "_bin_mean_at_close"}, closed ? real'(env.perf["emitted"]) / real'(closed) : 0.0);
    env.metric({prefix, "_bins_aged_share"}, closed ? real'(env.perf["bins_aged"]) / real'(closed) : 0.0);
    env.metric({prefix, "_bins_early_share"}, closed ? real'(env.perf["bins_early"]) / real'(closed) : 0.0);
  endtask

  // segment policy registers as the frame used them
  task automatic print_policy(string prefix);
    bit [31:0] table0, table1, contact;
    env.apb.read(REG_SEG_TABLE0, table0);
    env.apb.read(REG_SEG_TABLE1, table1);
    env.apb.read(REG_CONTACT, contact);
    $display("NOTE %s_policy SEG_TABLE0 0x%08h SEG_TABLE1 0x%08h CONTACT %0d", prefix, table0, table1, contact);
  endtask

  // a frame with the encoder issue fraction read in windows, then the cause and lane counters
  task automatic render_counted(case_data c, string what, string prefix);
    real lowest, highest;
    int unsigned windows;
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_FRAME_DONE));
    env.clear_surfaces(c);
    env.start_frame();
    env.sample_enc_windows(what, lowest, highest, windows);
    env.wait_frame(c, env.frame_timeout(c), 0, what);
    void'(env.sb.compare(c, what));
    env.report_frame(what);
    env.apb.read_expect(REG_STATUS, 32'hC, '1, {what, ": STATUS after the frame"});
    env.metric({prefix, "_enc_issue_fraction"}, env.ratio(env.perf["enc_issue"], env.perf["enc_window"]));
    env.metric({prefix, "_enc_windows_full"}, real'(windows));
    env.metric({prefix, "_enc_window_lowest"}, lowest);
    env.metric({prefix, "_enc_window_highest"}, highest);
    env.read_cause_perf();
    env.report_cause_perf(what);
    env.check_cause_perf(what);
  endtask

  task automatic test_frame_content(string prefix);
    case_data c = get_case("CASE");
    if (c == null) return;
    env.prepare(c);
    render_counted(c, {prefix, " frame"}, prefix);
    content_metrics(prefix);
  endtask

  // figures of a content frame after render_counted
  task automatic content_metrics(string prefix);
    env.metric({prefix, "_mlp_issue_per_cycle"}, env.ratio(env.perf["issued"], env.perf["cycles"]));
    env.metric({prefix, "_mlp_steady_issue_rate"}, env.mlp.steady_rate());
    env.metric({prefix, "_rays_per_cycle"}, env.ratio(env.perf["rays"], env.perf["cycles"]));
    env.metric({prefix, "_frame_cycles"}, real'(env.perf["cycles"]));
    pipeline_metrics(prefix);
    print_policy(prefix);
  endtask

  // The image depends on nothing but the registers and the scene. The second
  // case ends rays mid-segment, which squashes samples at every stage.
  task automatic test_frame_orders();
    string mlp_profiles[5] = '{"random", "fixed256", "inorder", "short", "random"};
    string axi_profiles[5] = '{"default", "quick", "slow", "default", "late_b"};
    int unsigned ready_pct[5] = '{100, 100, 60, 85, 40};
    string plusargs[2] = '{"CASE", "CASE_B"};
    foreach (plusargs[k]) begin
      bit [255:0] color[], depth[];
      case_data c = get_case(plusargs[k]);
      if (c == null) return;
      env.prepare(c);
      foreach (mlp_profiles[i]) begin
        string what = $sformatf("%s run %0d (MLP %s ready %0d%%, AXI %s)", plusargs[k], i, mlp_profiles[i],
                                ready_pct[i], axi_profiles[i]);
        env.mlp.set_latency(mlp_profiles[i]);
        env.mlp.ready_pct = ready_pct[i];
        env.axi.set_timing(axi_profiles[i]);
        env.render(c, what);
        if (i == 0) env.sb.snapshot(c, color, depth);
        else void'(env.sb.same_as(c, color, depth, what));
        if (env.perf["terminated"] == 0) tb_fail({what, ": no ray terminated, the runs do not exercise termination"});
        if (k == 1 && env.perf["squashed"] == 0) tb_fail({what, ": no sample squashed"});
        $display("%s: %0d squashed, %0d bins full, %0d aged, %0d early", what, env.perf["squashed"],
                 env.perf["bins_full"], env.perf["bins_aged"], env.perf["bins_early"]);
      end
    end
    env.mlp.set_latency("random");
    env.mlp.ready_pct = 100;
    env.axi.set_timing("default");
  endtask

  // rays taken per cycle while the ray table is filling, from PERF_RAYS read in the frame
  task automatic sample_ray_rate(case_data c, output real rate);
    longint first_cycle = -1, last_cycle = -1;
    bit [31:0] first_rays, last_rays, rays;
    int unsigned total = c.tiles() * TILE_PIXELS;
    rate = 0.0;
    while (env.ctl.irq !== 1'b1) begin
      env.apb.read(REG_PERF_RAYS, rays);
      if (rays > 0 && rays < total) begin
        if (first_cycle < 0) begin
          first_cycle = env.apb.done_cycle;
          first_rays = rays;
        end
        last_cycle = env.apb.done_cycle;
        last_rays = rays;
      end
    end
    if (last_cycle > first_cycle) rate = real'(last_rays - first_rays) / real'(last_cycle - first_cycle);
    else tb_fail("too few PERF_RAYS samples to measure the ray path");
  endtask

  task automatic test_frame_miss();
    real rate;
    case_data c = get_case("CASE");
    if (c == null) return;
    env.axi.set_timing("quick");
    env.prepare(c);
    env.render(c, "all-miss frame");
    env.clear_surfaces(c);
    env.start_frame();
    sample_ray_rate(c, rate);
    env.wait_frame(c, env.frame_timeout(c), 0, "all-miss frame, polled");
    void'(env.sb.compare(c, "all-miss frame, polled"));
    env.metric("miss_ray_table_rays_per_cycle", rate);
    if (env.perf["emitted"] != 0) tb_fail($sformatf("all-miss frame emitted %0d samples", env.perf["emitted"]));
    env.metric("miss_frame_rays_per_cycle", env.ratio(env.perf["rays"], env.perf["cycles"]));
    env.metric("miss_ray_path_rays_per_cycle", env.ray_path_rate(c));
    env.metric("miss_write_bound_rays_per_cycle", env.write_bound_rate());
  endtask

  task automatic test_frame_empty();
    real rate;
    case_data c = get_case("CASE");
    if (c == null) return;
    env.axi.set_timing("quick");
    env.prepare(c);
    env.render(c, "empty-scene frame");
    env.metric("empty_frame_rays_per_cycle", env.ratio(env.perf["rays"], env.perf["cycles"]));
    env.metric("empty_ray_path_rays_per_cycle", env.ray_path_rate(c));
    env.metric("empty_write_bound_rays_per_cycle", env.write_bound_rate());
    if (env.perf["emitted"] != 0 || env.mlp.handshakes != 0)
      tb_fail($sformatf("empty scene emitted %0d samples and sent %0d MLP requests", env.perf["emitted"],
                        env.mlp.handshakes));

    // the same frame with PERF_RAYS polled while rays arrive
    env.clear_surfaces(c);
    env.start_frame();
    sample_ray_rate(c, rate);
    env.wait_frame(c, env.frame_timeout(c), 0, "empty-scene frame, polled");
    void'(env.sb.compare(c, "empty-scene frame, polled"));
    env.metric("empty_ray_table_rays_per_cycle", rate);
  endtask

  task automatic test_frame_sparse();
    case_data c = get_case("CASE");
    if (c == null) return;
    env.prepare(c);
    render_counted(c, "sparse frame", "sparse");
    env.metric("sparse_rays_per_cycle", env.ratio(env.perf["rays"], env.perf["cycles"]));
    env.metric("sparse_frame_cycles", real'(env.perf["cycles"]));
  endtask

  // Every ray that walks through occupied coarse cells is in lane 0, so lane 0
  // holds far more rays than its threads while the ray table has free slots.
  // A hit ray is taken whenever its lane has a free slot, and lane 0 has more
  // slots than rays that hit, so every ray is taken long before lane 0 has
  // walked them: within a quarter of the cycles that its grid points need at
  // two points a cycle.
  task automatic test_lane_walk();
    longint unsigned others = 0;
    longint taken_at = -1;
    bit [31:0] rays;
    case_data c = get_case("CASE");
    if (c == null) return;
    env.prepare(c);
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_FRAME_DONE));
    env.clear_surfaces(c);
    env.start_frame();
    while (env.ctl.irq !== 1'b1 && taken_at < 0) begin
      env.apb.read(REG_PERF_RAYS, rays);
      if (rays == 32'(c.counts["rays"])) taken_at = env.apb.done_cycle - env.frame_start_cycle;
    end
    env.wait_frame(c, env.frame_timeout(c) + 200_000, 0, "lane walk frame");
    void'(env.sb.compare(c, "lane walk frame"));
    env.report_frame("lane walk frame");
    env.read_cause_perf();
    env.report_cause_perf("lane walk frame");
    env.check_cause_perf("lane walk frame");

    for (int lane = 1; lane < NUM_LANES; lane++)
      if (env.perf[$sformatf("lane%0d_points", lane)] > others) others = env.perf[$sformatf("lane%0d_points", lane)];
    if (env.perf["lane0_points"] <= 4 * others || env.perf["lane0_points"] < env.perf["emitted"])
      tb_fail($sformatf("lane walk frame: lane 0 examined %0d grid points, another lane %0d, %0d samples emitted",
                        env.perf["lane0_points"], others, env.perf["emitted"]));
    if (env.perf["slots_peak"] >= NUM_SLOTS)
      tb_fail($sformatf("lane walk frame: PERF slots_peak %0d, the ray table filled", env.perf["slots_peak"]));
    $display("lane walk frame: every ray taken %0d cycles after the start, lane 0 examined %0d grid points",
             taken_at, env.perf["lane0_points"]);
    if (taken_at < 0 || taken_at > longint'(env.perf["lane0_points"]) / 8)
      tb_fail($sformatf("lane walk frame: rays taken by cycle %0d, later than %0d, an eighth of lane 0's grid points",
                        taken_at, env.perf["lane0_points"] / 8));
    env.metric("lane_walk_rays_taken_cycles", real'(taken_at));
    env.metric("lane_walk_lane0_held_share", 1.0 - env.ratio(env.perf["lane0_no_thread"], env.perf["cycles"]));
    env.metric("lane_walk_slots_peak", real'(env.perf["slots_peak"]));
    env.metric("lane_walk_frame_cycles", real'(env.perf["cycles"]));
  endtask

  // Every sample is in one brick, so the brick's bins close one after another and one is open at
  // a time. How many close full depends on when the encoder would idle, but the samples reach
  // the binner more slowly than the encoder takes them, so bins close early.
  task automatic test_frame_onebrick();
    longint unsigned closed;
    case_data c = get_case("CASE");
    if (c == null) return;
    env.prepare(c);
    env.render(c, "one-brick frame");
    env.metric("onebrick_enc_issue_fraction", env.ratio(env.perf["enc_issue"], env.perf["enc_window"]));
    pipeline_metrics("onebrick");
    closed = longint'(env.perf["bins_full"]) + env.perf["bins_aged"] + env.perf["bins_early"];
    if (closed * BIN_DEPTH < env.perf["emitted"])
      tb_fail($sformatf("one-brick frame: %0d bins closed (%0d full) for %0d samples", closed,
                        env.perf["bins_full"], env.perf["emitted"]));
    env.check_bins("one-brick frame, one open bin", 1);
    if (env.perf["bins_early"] == 0)
      tb_fail($sformatf("one-brick frame: no bin closed early, %0d full and %0d aged", env.perf["bins_full"],
                        env.perf["bins_aged"]));
  endtask

  // another segment table and contact count give the identical image
  task automatic test_frame_policy();
    bit [255:0] color[], depth[];
    case_data a = get_case("CASE");
    case_data b = get_case("CASE_B");
    if (a == null || b == null) return;
    env.prepare(a);
    env.render(a, "small frame, reset segment policy");
    env.sb.snapshot(a, color, depth);
    print_policy("policy_reset");
    pipeline_metrics("policy_reset");
    env.write_case_regs(b);
    env.render(b, "small frame, other segment policy");
    void'(env.sb.same_as(b, color, depth, "small frame, other segment policy"));
    print_policy("policy_other");
    pipeline_metrics("policy_other");
  endtask

  // termination at a given place in a segment, at the first sample and never
  task automatic test_term(string which);
    case_data c = get_case("CASE");
    if (c == null) return;
    env.prepare(c);
    env.render(c, {"termination ", which});
    if (env.perf["terminated"] == 0) tb_fail($sformatf("termination %s: no ray terminated", which));
    env.metric($sformatf("term_%s_squash_fraction", which), env.ratio(env.perf["squashed"], env.perf["emitted"]));
    env.metric($sformatf("term_%s_term_last", which), real'(env.perf["term_last"]));
    case (which)
      // equal table entries fix the segment cuts, so only the model's terminations on a last sample can count
      "first", "middle":
        if (env.perf["term_last"] > 32'(c.counts["term_last"]))
          tb_fail($sformatf("termination %s: PERF term_last %0d, at most %0d terminations on a last sample", which,
                            env.perf["term_last"], c.counts["term_last"]));
      "last":
        if (env.perf["term_last"] == 0)
          tb_fail("termination on last samples: PERF term_last is zero, no ray terminated on its last sample in flight");
      default: ;
    endcase
  endtask

  task automatic test_term_thresh();
    case_data zero = get_case("CASE");
    case_data high = get_case("CASE_B");
    if (zero == null || high == null) return;
    env.prepare(zero);
    env.render(zero, "threshold zero");
    if (env.perf["terminated"] != 0 || env.perf["squashed"] != 0)
      tb_fail($sformatf("threshold zero: %0d rays terminated, %0d samples squashed", env.perf["terminated"],
                        env.perf["squashed"]));
    env.write_case_regs(high);
    env.render(high, "threshold above 1.0");
    env.metric("thresh_max_squash_fraction", env.ratio(env.perf["squashed"], env.perf["emitted"]));
  endtask

  // both ends of the origin range render, one step beyond is refused on every axis
  task automatic test_origin_range();
    bit [31:0] beyond[2] = '{32'h00BF_FFFF, 32'h0048_0000};
    string ends[2] = '{"CASE_LO", "CASE_HI"};
    case_data c;
    foreach (ends[e]) begin
      c = get_case(ends[e]);
      if (c == null) return;
      env.prepare(c);
      env.render(c, $sformatf("origin %s frame", ends[e]));
    end
    for (int axis = 0; axis < 3; axis++) begin
      foreach (beyond[b]) begin
        bit [11:0] addr = REG_POSE_BASE + 12'(16 * axis + 12);
        bit [31:0] saved = c.reg_value(addr, 0);
        bit [31:0] status;
        int unsigned writes = env.axi.aw_count;
        env.apb.write(addr, beyond[b]);
        env.apb.write(REG_CTRL, 32'h1);
        env.cycles(20);
        env.read_status(status);
        if (status[STATUS_FRAME_BUSY]) tb_fail("frame started with the origin out of range");
        env.expect_irq(irq_bit(IRQ_ERR_ORIGIN), $sformatf("origin axis %0d = 0x%06h", axis, beyond[b]));
        if (env.axi.aw_count != writes) tb_fail("refused frame wrote to memory");
        env.apb.write(addr, saved);
      end
    end
    // the last case renders again with its own origin
    env.render(c, "frame after the refused starts");
  endtask

  // resets

  // wait until the frame has samples at the MLP and tile writes on AXI
  task automatic wait_traffic(int unsigned mlp_min, bit need_writes, longint unsigned timeout);
    longint deadline = env.now() + longint'(timeout);
    while (env.now() < deadline &&
           !(env.mlp.count_outstanding() >= mlp_min && (!need_writes || env.axi.writes_out > 0)))
      @(negedge env.ctl.clk);
    if (env.now() >= deadline)
      tb_fail($sformatf("no traffic to reset in: %0d MLP outstanding, %0d writes outstanding",
                        env.mlp.count_outstanding(), env.axi.writes_out));
  endtask

  // access in the first cycle the block is out of reset
  task automatic apb_after_release();
    bit [31:0] data;
    bit err;
    env.apb.xfer(1'b0, REG_ID, 0, 4'h0, data, err);
    if (err || data != BLOCK_ID)
      tb_fail($sformatf("ID read right after reset: 0x%08h err %0b", data, err));
    env.apb.read_expect(REG_STATUS, 32'h8, '1, "STATUS right after reset");
    env.apb.read_expect(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS right after reset");
  endtask

  task automatic test_reset_frame();
    case_data c = get_case("CASE");
    if (c == null) return;
    env.mlp.set_latency("reset");
    env.mlp.reset_with_block = 0;
    env.prepare(c);
    env.clear_surfaces(c);
    env.start_frame();
    wait_traffic(64, 1, 400_000);
    $display("reset with %0d MLP requests and %0d AXI writes outstanding",
             env.mlp.count_outstanding(), env.axi.writes_out);
    // reset from the flop, the MLP keeps running
    env.reset_block(6, 0);
    apb_after_release();
    env.wait_quiet_window();
    if (env.mlp.stale_left != 0)
      tb_fail($sformatf("test setup: %0d stale MLP responses left after the quiet window", env.mlp.stale_left));
    env.apb.read_expect(REG_IRQ_STATUS, 32'h0, '1, "stale MLP responses in the quiet window");
    env.apb.read_expect(REG_STATUS, 32'h8, '1, "STATUS after reset in a frame");
    $display("%0d stale MLP responses arrived after the release", env.mlp.stale_in_window);
    if (env.mlp.stale_in_window == 0) tb_fail("test setup: no stale response arrived after the release");

    // the scene must be loaded again, a frame before that is refused
    env.write_case_regs(c);
    env.apb.write(REG_CTRL, 32'h1);
    env.cycles(4);
    env.expect_irq(irq_bit(IRQ_ERR_NO_SCENE), "frame start after reset");
    env.scene_load();
    env.render(c, "frame after reset");
  endtask

  // reset while requests of terminated rays are still at the MLP, which keeps running
  task automatic test_reset_dead();
    case_data c = get_case("CASE");
    case_data clean = get_case("CASE_B");
    string profiles[4] = '{"random", "fixed256", "inorder", "random"};
    bit [31:0] terminated, composited;
    if (c == null || clean == null) return;
    env.mlp.reset_with_block = 0;
    env.prepare(c);
    // a frame that ends before enough dead requests pile up is run again under another latency profile
    foreach (profiles[i]) begin
      env.mlp.set_latency(profiles[i]);
      env.clear_surfaces(c);
      env.start_frame();
      while (env.ctl.irq !== 1'b1 && env.mlp.count_dead_outstanding(32) < 4) @(negedge env.ctl.clk);
      if (env.mlp.count_dead_outstanding(32) >= 4) break;
      env.wait_frame(c, env.frame_timeout(c), 0, $sformatf("frame without enough dead requests, MLP %s", profiles[i]));
    end
    if (env.mlp.count_dead_outstanding(32) < 2)
      tb_fail($sformatf("test setup: %0d requests of dead slots outstanding", env.mlp.count_dead_outstanding(32)));
    // a threshold above 1.0 ends every ray at its first composited sample
    env.apb.read(REG_PERF_TERMINATED, terminated);
    env.apb.read(REG_PERF_COMPOSITED, composited);
    if (terminated == 0 || composited < terminated)
      tb_fail($sformatf("before the reset: PERF terminated %0d composited %0d", terminated, composited));
    $display("reset with %0d MLP requests outstanding, %0d of them of slots terminated 32 or more cycles ago",
             env.mlp.count_outstanding(), env.mlp.count_dead_outstanding(32));
    env.reset_block(6, 0);
    apb_after_release();
    env.wait_quiet_window();
    if (env.mlp.stale_left != 0)
      tb_fail($sformatf("test setup: %0d stale MLP responses left after the quiet window", env.mlp.stale_left));
    env.apb.read_expect(REG_IRQ_STATUS, 32'h0, '1, "stale responses of dead slots in the quiet window");
    env.apb.read_expect(REG_STATUS, 32'h8, '1, "STATUS after reset with dead slots");
    $display("MLP model: %0d requests of dead slots outstanding at the reset, %0d of their responses delivered after the release",
             env.mlp.stale_dead, env.mlp.stale_dead_delivered);
    if (env.mlp.stale_dead_delivered < 2)
      tb_fail($sformatf("test setup: %0d responses of dead slots delivered after the release",
                        env.mlp.stale_dead_delivered));

    env.write_case_regs(c);
    env.scene_load();
    env.render(c, "frame after reset with dead slots outstanding");
    // the clean case leaves the threshold at its reset value
    env.apb.write(REG_T_THRESH, clean.reg_value(REG_T_THRESH, 32'h0000_0347));
    env.write_case_regs(clean);
    env.render(clean, "clean frame after reset with dead slots outstanding");
  endtask

  task automatic test_reset_load();
    case_data c = get_case("CASE");
    bit [31:0] data;
    bit err;
    if (c == null) return;
    env.load_scene_image(c);
    env.write_case_regs(c);
    env.apb.write(REG_CTRL, 32'h2);
    while (env.axi.reads_out < 4) @(negedge env.ctl.clk);
    $display("reset with %0d AXI reads outstanding", env.axi.reads_out);

    // asynchronous assertion, the MLP is reset with the block
    env.mlp.reset_with_block = 1;
    fork
      env.reset_block(5, 1);
      begin
        // a transfer started in reset is held until the block leaves it
        env.cycles(2);
        env.apb.xfer(1'b0, REG_ID, 0, 4'h0, data, err);
        if (err || data != BLOCK_ID)
          tb_fail($sformatf("ID read started in reset: 0x%08h err %0b", data, err));
      end
    join
    apb_after_release();
    env.apb.read_expect(REG_STATUS, 32'h8, '1, "STATUS after reset in a load");

    env.write_case_regs(c);
    env.scene_load();
    env.render(c, "frame after reset in a load");

    // and once more in a frame, with the MLP reset too
    env.start_frame();
    wait_traffic(64, 0, 400_000);
    env.reset_block(3, 1);
    apb_after_release();
    env.write_case_regs(c);
    env.scene_load();
    env.render(c, "frame after asynchronous reset in a frame");
  endtask

  // errors

  task automatic test_err_axi_read();
    case_data c = get_case("CASE");
    bit [31:0] status, irq;
    int unsigned beats_before;
    if (c == null) return;
    env.load_scene_image(c);
    env.write_case_regs(c);
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_SCENE_DONE));

    // two errors in the fine grid
    env.axi.arm_errors();
    env.axi.rd_err_beat[300] = 1;
    env.axi.rd_err_beat[301] = 1;
    beats_before = env.axi.r_beats;
    env.apb.write(REG_CTRL, 32'h2);
    env.wait_irq(irq_bit(IRQ_SCENE_DONE), 400_000, "failed scene load", irq);
    env.read_status(status);
    if (status[STATUS_SCENE_VALID] || status[STATUS_SCENE_LOADING])
      tb_fail($sformatf("STATUS 0x%02h after a failed load", status));
    env.expect_irq(irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_ERR_AXI_READ), "failed scene load");
    if (env.axi.reads_out != 0) tb_fail("load ended with reads outstanding");
    if (env.axi.r_beats - beats_before >= LOAD_BURSTS * SCENE_BURST_BEATS)
      tb_fail("loader kept issuing bursts after the error response");
    $display("failed load took %0d beats", env.axi.r_beats - beats_before);

    // no frame on a failed scene
    env.apb.write(REG_CTRL, 32'h1);
    env.cycles(4);
    env.expect_irq(irq_bit(IRQ_ERR_NO_SCENE), "frame start after a failed load");

    // an error in the last beat of the image
    env.axi.arm_errors();
    env.axi.rd_err_beat[LOAD_BURSTS * SCENE_BURST_BEATS - 1] = 1;
    env.apb.write(REG_CTRL, 32'h2);
    env.wait_irq(irq_bit(IRQ_SCENE_DONE), 400_000, "scene load failing on its last beat", irq);
    env.read_status(status);
    if (status[STATUS_SCENE_VALID]) tb_fail("SCENE_VALID after an error on the last beat");
    env.expect_irq(irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_ERR_AXI_READ), "load failing on its last beat");

    // clean load recovers
    env.axi.arm_errors();
    env.scene_load();
    env.render(c, "frame after failed loads");
  endtask

  task automatic test_err_axi_write();
    case_data c = get_case("CASE");
    if (c == null) return;
    env.prepare(c);
    env.axi.arm_errors();
    env.axi.wr_err_resp[1] = 1;
    env.axi.wr_err_resp[2 * c.tiles() - 1] = 1;
    env.render(c, "frame with write errors", 0, irq_bit(IRQ_ERR_AXI_WRITE));
    if (env.axi.wr_errors_sent != 2) tb_fail($sformatf("%0d write errors sent, 2 planned", env.axi.wr_errors_sent));
    env.axi.arm_errors();
    env.render(c, "frame after write errors");
  endtask

  task automatic test_err_mlp_tag();
    case_data c = get_case("CASE");
    if (c == null) return;

    // any tag is unexpected while idle
    env.wait_quiet_window();
    env.mlp.inject_tag = 13'h0155;
    env.mlp.inject_request = 1;
    env.cycles(6);
    env.expect_irq(irq_bit(IRQ_ERR_MLP_TAG), "unexpected tag while idle");

    // dropped in a frame, the image is unaffected
    env.prepare(c);
    env.clear_surfaces(c);
    env.start_frame();
    wait_traffic(32, 0, 400_000);
    env.mlp.inject_tag = 13'($urandom());
    env.mlp.inject_request = 1;
    env.cycles(400);
    env.mlp.inject_tag = 13'($urandom());
    env.mlp.inject_request = 1;
    env.wait_frame(c, env.frame_timeout(c), irq_bit(IRQ_ERR_MLP_TAG), "frame with unexpected tags");
    void'(env.sb.compare(c, "frame with unexpected tags"));
    if (env.mlp.injected != 3) tb_fail($sformatf("%0d unexpected tags sent, 3 planned", env.mlp.injected));
  endtask

  task automatic test_err_no_scene();
    case_data c = get_case("CASE");
    bit [31:0] status;
    if (c == null) return;
    env.load_scene_image(c);
    env.write_case_regs(c);
    env.apb.write(REG_CTRL, 32'h1);
    env.cycles(10);
    env.read_status(status);
    if (status != 32'h8) tb_fail($sformatf("STATUS 0x%02h after a refused frame", status));
    env.expect_irq(irq_bit(IRQ_ERR_NO_SCENE), "frame start without a scene");

    // refused while the load runs, and for a start and load in one write
    env.apb.write(REG_CTRL, 32'h3);
    env.cycles(2);
    env.read_status(status);
    if (!(status[STATUS_SCENE_LOADING] || status[STATUS_LOAD_PENDING]) || status[STATUS_FRAME_BUSY])
      tb_fail($sformatf("STATUS 0x%02h after CTRL = 3 without a scene", status));
    env.apb.write(REG_CTRL, 32'h1);
    env.cycles(2);
    // a second load request while loading is ignored
    env.apb.write(REG_CTRL, 32'h2);
    begin
      bit [31:0] irq;
      env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_SCENE_DONE));
      env.wait_irq(irq_bit(IRQ_SCENE_DONE), 400_000, "load after CTRL = 3", irq);
    end
    env.expect_irq(irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_ERR_NO_SCENE), "load with refused starts");
    env.cycles(200);
    if (env.axi.ar_count != LOAD_BURSTS)
      tb_fail($sformatf("%0d read bursts for one load of %0d", env.axi.ar_count, LOAD_BURSTS));
    env.read_status(status);
    if (status != 32'hC) tb_fail($sformatf("STATUS 0x%02h after the load, expected 0x0C", status));
    env.render(c, "frame after refused starts");
  endtask

  task automatic test_load_busy();
    case_data c = get_case("CASE");
    bit [31:0] status;
    int unsigned reads;
    bit [31:0] irq;
    if (c == null) return;
    env.prepare(c);

    // load requested in a frame is refused, the frame is unaffected
    env.clear_surfaces(c);
    env.start_frame();
    wait_traffic(16, 0, 400_000);
    reads = env.axi.ar_count;
    env.apb.write(REG_CTRL, 32'h2);
    env.read_status(status);
    if (status[STATUS_LOAD_PENDING] || status[STATUS_SCENE_LOADING] || !status[STATUS_SCENE_VALID])
      tb_fail($sformatf("STATUS 0x%02h after a load request in a frame", status));
    env.wait_frame(c, env.frame_timeout(c), irq_bit(IRQ_ERR_LOAD_BUSY), "frame with a refused load");
    void'(env.sb.compare(c, "frame with a refused load"));
    env.cycles(100);
    if (env.axi.ar_count != reads) tb_fail("a refused load read memory");

    // start and load in one write, the frame runs and the load is refused
    env.clear_surfaces(c);
    env.start_frame();
    env.apb.write(REG_CTRL, 32'h3);
    env.wait_frame(c, env.frame_timeout(c), irq_bit(IRQ_ERR_LOAD_BUSY) | irq_bit(IRQ_ERR_START_BUSY),
                   "frame with CTRL = 3 while busy");
    void'(env.sb.compare(c, "frame with CTRL = 3 while busy"));

    env.clear_surfaces(c);
    env.apb.write(REG_CTRL, 32'h3);
    env.frame_start_cycle = env.now();
    env.mlp.clear_stats();
    env.wait_frame(c, env.frame_timeout(c), irq_bit(IRQ_ERR_LOAD_BUSY), "frame from CTRL = 3");
    void'(env.sb.compare(c, "frame from CTRL = 3"));
    env.read_status(status);
    if (!status[STATUS_SCENE_VALID] || status[STATUS_LOAD_PENDING] || status[STATUS_SCENE_LOADING])
      tb_fail($sformatf("STATUS 0x%02h after CTRL = 3 with a scene", status));

    // load requested in the cycle FRAME_DONE is seen, held until idle and then done
    env.clear_surfaces(c);
    env.start_frame();
    while (env.ctl.irq !== 1'b1) @(negedge env.ctl.clk);
    reads = env.axi.ar_count;
    env.apb.write(REG_CTRL, 32'h2);
    env.read_status(status);
    $display("STATUS 0x%02h right after a load request at frame done (LOAD_PENDING %0b)",
             status, status[STATUS_LOAD_PENDING]);
    if (!(status[STATUS_LOAD_PENDING] || status[STATUS_SCENE_LOADING] || status[STATUS_SCENE_VALID] == 0))
      tb_fail($sformatf("load request at frame done was dropped, STATUS 0x%02h", status));
    env.wait_irq(irq_bit(IRQ_SCENE_DONE), 400_000, "load requested at frame done", irq);
    env.expect_irq(irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_SCENE_DONE), "load requested at frame done");
    void'(env.sb.compare(c, "frame ended by a load request"));
    if (env.axi.ar_count - reads != LOAD_BURSTS)
      tb_fail($sformatf("%0d read bursts for the load after the frame", env.axi.ar_count - reads));
    env.render(c, "frame after the held load");
  endtask

  task automatic test_start_busy();
    case_data c = get_case("CASE");
    bit [31:0] status;
    if (c == null) return;
    env.prepare(c);
    env.clear_surfaces(c);
    env.start_frame();
    env.cycles(50);
    env.apb.write(REG_CTRL, 32'h1);
    env.read_status(status);
    if (!status[STATUS_FRAME_BUSY]) tb_fail($sformatf("STATUS 0x%02h in a frame", status));

    // frame registers written now belong to the next frame
    env.apb.write(REG_BG_RG, 32'h1234_5678);
    env.apb.write(REG_IMG_TILES, 32'h0303);
    env.apb.write(REG_RGBA_BASE_LO, 32'h0000_0000);
    env.apb.write(REG_POSE_BASE + 12'h0C, 32'h00BF_FFFF);
    wait_traffic(16, 0, 400_000);
    env.apb.write(REG_CTRL, 32'h1);
    env.wait_frame(c, env.frame_timeout(c), irq_bit(IRQ_ERR_START_BUSY), "frame with refused starts");
    void'(env.sb.compare(c, "frame with refused starts"));

    // the origin written in the frame is checked at the next start
    env.apb.write(REG_CTRL, 32'h1);
    env.cycles(4);
    env.expect_irq(irq_bit(IRQ_ERR_ORIGIN), "start with the origin written in the frame");
    env.write_case_regs(c);
    env.render(c, "frame after refused starts");
  endtask

  // reset_in_write

  // A write whose access phase is under way when the reset is asserted is held and lands on the
  // reset values once the block is out of reset. The byte strobe covers IMG_TILES bits 7:0 only,
  // so the other byte shows which value it landed on.
  task automatic test_reset_in_write();
    bit [31:0] data;
    bit err;
    longint asserted_at = -1, released_at = -1;
    env.mlp.reset_with_block = 1;
    env.apb.write(REG_IMG_TILES, 32'h0000_0505);
    env.apb.write(REG_IRQ_ENABLE, 32'h0000_0003);
    env.cycles(3);
    fork
      begin
        wait (env.apb.vif.psel === 1'b1 && env.apb.vif.penable === 1'b1);
        #1;
        env.ctl.rst_async_n = 1'b0;
        asserted_at = env.now();
        repeat (6) @(negedge env.ctl.clk);
        env.ctl.rst_req_n = 1'b0;
        @(negedge env.ctl.clk);
        env.ctl.rst_async_n = 1'b1;
        env.ctl.rst_req_n = 1'b1;
        released_at = env.now();
      end
    join_none
    env.apb.xfer(1'b1, REG_IMG_TILES, 32'h0000_0A0A, 4'h1, data, err);
    $display("write to IMG_TILES: reset asserted in its access phase at %0d, released at %0d, write completed at %0d",
             asserted_at, released_at, env.apb.done_cycle);
    if (err) tb_fail("write held across a reset completed with PSLVERR");
    if (asserted_at < 0 || released_at < 0 || env.apb.done_cycle <= released_at)
      tb_fail("write held across a reset completed before the block left reset");
    env.apb.read_expect(REG_IMG_TILES, 32'h0000_010A, '1, "IMG_TILES after a write held across a reset");
    env.apb.read_expect(REG_IRQ_ENABLE, 32'h0, '1, "IRQ_ENABLE after the reset");
    env.apb.read_expect(REG_STATUS, 32'h8, '1, "STATUS after the reset");
  endtask

  // timing

  task automatic test_late_bresp();
    case_data c = get_case("CASE");
    if (c == null) return;
    env.prepare(c);
    env.axi.set_timing("late_b");
    env.render(c, "frame with late write responses");
    env.metric("late_b_rays_per_cycle", env.ratio(env.perf["rays"], env.perf["cycles"]));
    env.metric("late_b_frame_cycles", real'(env.perf["cycles"]));
    env.axi.set_timing("default");
    env.render(c, "frame with random write responses");
    env.metric("random_b_frame_cycles", real'(env.perf["cycles"]));
  endtask

  // load_after_done

  bit          holding_dead;
  int unsigned held_dead;

  // With every ray ended on its first sample, the responses of its later samples are held to the
  // 256-cycle latency limit while the others come within 40 to 60 cycles, so some are still
  // outstanding at FRAME_DONE and the engine is not idle when the load is requested. Up to six
  // frames are tried; the holding goes on until the caller clears holding_dead.
  task automatic load_at_busy_done(case_data c, output bit requested, output int unsigned reads,
                                   output longint done_at, output bit [31:0] status);
    requested = 0;
    reads = 0;
    done_at = 0;
    status = 0;
    holding_dead = 1;
    held_dead = 0;
    fork
      while (holding_dead) begin
        @(negedge env.ctl.clk);
        foreach (env.mlp.pending[i])
          if (env.mlp.pending[i].due < env.mlp.pending[i].issued + 255 && env.mlp.is_dead(env.mlp.pending[i].tag, 0)) begin
            env.mlp.pending[i].due = env.mlp.pending[i].issued + 255;
            held_dead++;
          end
      end
    join_none

    // writes answered quickly, so FRAME_DONE follows the last pixel closely
    env.mlp.set_latency("short");
    env.axi.set_timing("quick");

    for (int k = 0; k < 6 && !requested; k++) begin
      string what = $sformatf("frame %0d", k);
      env.clear_surfaces(c);
      env.start_frame();
      while (env.ctl.irq !== 1'b1) @(negedge env.ctl.clk);
      env.read_status(status);
      if (!status[STATUS_ENGINE_IDLE]) begin
        reads = env.axi.ar_count;
        env.apb.write(REG_CTRL, 32'h2);
        done_at = env.apb.done_cycle;
        env.read_status(status);
        $display("%s: STATUS 0x%02h after a load request at frame done, %0d responses held, %0d of them outstanding",
                 what, status, held_dead, env.mlp.count_dead_outstanding(0));
        requested = 1;
      end else begin
        $display("%s: engine idle at frame done, %0d responses held", what, held_dead);
        env.expect_irq(irq_bit(IRQ_FRAME_DONE), what);
        void'(env.sb.compare(c, what));
      end
    end
    if (!requested) begin
      holding_dead = 0;
      tb_fail("test setup: every frame ended with the engine idle, no load was requested");
    end
  endtask

  task automatic test_load_after_done();
    case_data c = get_case("CASE");
    bit [31:0] status, irq;
    int unsigned reads;
    int unsigned pending_busy = 0;
    bit requested;
    longint done_at, deadline;
    if (c == null) return;
    env.prepare(c);
    load_at_busy_done(c, requested, reads, done_at, status);
    if (!requested) return;

    // pending until idle, with no scene read and SCENE_VALID clear
    deadline = env.now() + 20_000;
    while (status[STATUS_LOAD_PENDING] && env.now() < deadline) begin
      if (status[STATUS_FRAME_BUSY] || status[STATUS_SCENE_VALID] || status[STATUS_SCENE_LOADING])
        tb_fail($sformatf("STATUS 0x%02h with the load pending after frame done", status));
      if (env.axi.ar_count != reads) tb_fail("scene read while the load was pending");
      if (!status[STATUS_ENGINE_IDLE]) pending_busy++;
      env.read_status(status);
    end
    holding_dead = 0;
    env.mlp.set_latency("random");
    $display("load pending for about %0d cycles, %0d status reads with ENGINE_IDLE clear", env.now() - done_at,
             pending_busy);
    if (status[STATUS_LOAD_PENDING]) tb_fail($sformatf("load still pending 20000 cycles after frame done, STATUS 0x%02h", status));
    if (pending_busy == 0) tb_fail("LOAD_PENDING was never seen with ENGINE_IDLE clear");
    if (env.mlp.count_dead_outstanding(0) != 0)
      tb_fail($sformatf("load left pending with %0d requests of ended rays outstanding", env.mlp.count_dead_outstanding(0)));

    env.wait_irq(irq_bit(IRQ_SCENE_DONE), 400_000, "load requested at frame done", irq);
    env.expect_irq(irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_SCENE_DONE), "load requested at frame done");
    env.read_status(status);
    if (!status[STATUS_SCENE_VALID] || status[STATUS_LOAD_PENDING] || status[STATUS_SCENE_LOADING])
      tb_fail($sformatf("STATUS 0x%02h after the held load", status));
    if (env.axi.ar_count - reads != LOAD_BURSTS)
      tb_fail($sformatf("%0d read bursts for the load after the frame", env.axi.ar_count - reads));
    void'(env.sb.compare(c, "frame ended by a load request"));
    env.render(c, "frame after the held load");
  endtask

  // load_pending_requests

  // A frame start, a second load request and both in one write, all made while a load waits for the
  // engine to go idle: each start is refused with ERR_NO_SCENE and leaves the counters, and the
  // load requests are ignored, so exactly one load runs. SCENE_BASE written while the load is
  // pending moves it to a copy of the scene.
  task automatic test_load_pending_requests();
    localparam bit [39:0] MovedBase = 40'h07_0080_0000;
    case_data c = get_case("CASE");
    bit [31:0] status, irq, rays;
    int unsigned reads, writes, moved = 0, stale = 0;
    bit requested;
    longint done_at, deadline;
    if (c == null) return;
    env.prepare(c);
    foreach (c.scene[i]) env.axi.write_beat(MovedBase + 40'(32 * i), c.scene[i]);
    load_at_busy_done(c, requested, reads, done_at, status);
    if (!requested) return;
    if (!status[STATUS_LOAD_PENDING]) begin
      holding_dead = 0;
      tb_fail($sformatf("test setup: STATUS 0x%02h, the load is not pending after its request", status));
      return;
    end

    writes = env.axi.aw_count;
    env.apb.write(REG_CTRL, 32'h1);
    env.apb.write(REG_CTRL, 32'h2);
    env.apb.write(REG_CTRL, 32'h3);
    env.apb.write(REG_SCENE_BASE_LO, MovedBase[31:0]);
    env.apb.write(REG_SCENE_BASE_HI, {24'h0, MovedBase[39:32]});
    env.read_status(status);
    $display("STATUS 0x%02h after the requests made %0d cycles after the load request", status, env.now() - done_at);
    if (!status[STATUS_LOAD_PENDING])
      tb_fail($sformatf("test setup: STATUS 0x%02h, the load left LOAD_PENDING before the requests made in it", status));
    if (status[STATUS_FRAME_BUSY] || status[STATUS_SCENE_VALID])
      tb_fail($sformatf("STATUS 0x%02h after a frame start made while a load was pending", status));
    env.apb.read(REG_PERF_RAYS, rays);
    if (rays != 32'(c.counts["rays"]))
      tb_fail($sformatf("PERF_RAYS %0d after frame starts refused while a load was pending, the frame took %0d",
                        rays, c.counts["rays"]));

    deadline = env.now() + 20_000;
    while (status[STATUS_LOAD_PENDING] && env.now() < deadline) env.read_status(status);
    holding_dead = 0;
    env.mlp.set_latency("random");
    if (status[STATUS_LOAD_PENDING]) tb_fail($sformatf("load still pending 20000 cycles after frame done, STATUS 0x%02h", status));

    env.wait_irq(irq_bit(IRQ_SCENE_DONE), 400_000, "load with requests made while it was pending", irq);
    env.cycles(3000);
    env.expect_irq(irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_ERR_NO_SCENE),
                   "load with requests made while it was pending");
    env.read_status(status);
    if (!status[STATUS_SCENE_VALID] || status[STATUS_LOAD_PENDING] || status[STATUS_SCENE_LOADING])
      tb_fail($sformatf("STATUS 0x%02h after the load", status));
    if (env.axi.ar_count - reads != LOAD_BURSTS)
      tb_fail($sformatf("%0d read bursts after the load requests, one load of %0d expected", env.axi.ar_count - reads,
                        LOAD_BURSTS));
    if (env.axi.aw_count != writes) tb_fail("a frame start refused while a load was pending wrote to memory");
    foreach (env.axi.read_log[i])
      if (i >= reads && env.axi.read_log[i].id == AXI_ID_SCENE) begin
        if (env.axi.read_log[i].addr >= MovedBase && env.axi.read_log[i].addr < MovedBase + 40'(32 * c.scene_beats)) moved++;
        else stale++;
      end
    if (moved != LOAD_BURSTS || stale != 0)
      tb_fail($sformatf("%0d scene reads from the SCENE_BASE written while the load was pending and %0d elsewhere, %0d and 0 expected",
                        moved, stale, LOAD_BURSTS));
    void'(env.sb.compare(c, "frame that ended before the pending load"));
    env.render(c, "frame after the pending load");
  endtask

  // bin_stall

  // The MLP takes no request in the first 6,000 cycles of the frame, so closed bins pile up until
  // none is free and the marcher waits with segments half emitted. Every ray then ends on its first
  // sample while the rest of its segment is still in the binner, the encoder or the marcher.
  task automatic test_bin_stall();
    case_data c = get_case("CASE");
    longint unsigned stalled_handshakes = 0;
    if (c == null) return;
    env.prepare(c);
    env.mlp.set_latency("short");
    env.mlp.ready_pct = 0;
    fork
      begin
        env.cycles(6000);
        stalled_handshakes = env.mlp.handshakes;
        env.mlp.ready_pct = 100;
      end
    join_none
    env.render(c, "frame behind a stalled MLP", env.frame_timeout(c) + 6000);
    if (stalled_handshakes != 0) tb_fail($sformatf("test setup: %0d MLP requests taken in the stall", stalled_handshakes));
    if (env.perf["terminated"] == 0 || env.perf["squashed"] == 0)
      tb_fail($sformatf("frame behind a stalled MLP: %0d rays terminated, %0d samples squashed", env.perf["terminated"],
                        env.perf["squashed"]));
  endtask

  // every MLP response in the cycle of its own request handshake, with request backpressure
  task automatic test_mlp_latency_one();
    case_data c = get_case("CASE");
    if (c == null) return;
    env.prepare(c);
    env.mlp.same_cycle = 1;
    env.mlp.ready_pct = 70;
    env.render(c, "frame with MLP latency 1");
    $display("frame with MLP latency 1: %0d requests, %0d answered in their own cycle, %0d stalled cycles",
             env.mlp.handshakes, env.mlp.same_cycle_responses, env.mlp.stall_cycles);
    if (env.mlp.handshakes == 0 || env.mlp.same_cycle_responses != env.mlp.handshakes || env.mlp.pending.size() != 0)
      tb_fail($sformatf("frame with MLP latency 1: %0d requests, %0d same-cycle responses, %0d pending",
                        env.mlp.handshakes, env.mlp.same_cycle_responses, env.mlp.pending.size()));
    env.mlp.same_cycle = 0;
    env.mlp.ready_pct = 100;
  endtask

  task automatic test_mlp_fixed256();
    case_data c = get_case("CASE");
    if (c == null) return;
    env.axi.set_timing("quick");
    env.prepare(c);
    env.mlp.set_latency("fixed256");
    env.render(c, "frame with fixed MLP latency");
    env.metric("mlp_fixed256_issue_rate", env.mlp.steady_rate());
    env.metric("mlp_fixed256_max_outstanding", real'(env.mlp.max_outstanding));
    env.metric("mlp_fixed256_enc_issue_fraction", env.ratio(env.perf["enc_issue"], env.perf["enc_window"]));
    if (env.mlp.max_outstanding > MLP_MAX_OUT) tb_fail("more than 256 MLP requests outstanding");
  endtask

endclass
