class case_data;

  string       dir;
  bit [39:0]   scene_base;
  bit [39:0]   rgba_base;
  bit [39:0]   depth_base;
  int unsigned scene_beats;
  int unsigned rgba_beats;
  int unsigned depth_beats;
  int unsigned tiles_x;
  int unsigned tiles_y;

  bit [255:0]  scene[];
  bit [255:0]  exp_rgba[];
  bit [255:0]  exp_depth[];

  // hints, from the case's HINT_CTRL and hint surface addresses
  bit          hint_write;
  bit          hint_read;
  bit [39:0]   hint_base;
  bit [39:0]   prev_hint_base;
  bit [255:0]  exp_hint[];
  bit [255:0]  prev_hint[];
  int unsigned frames = 1;

  // walk index of the work tile whose hint reads the case has fail, -1 for none
  int          read_fail_work_tile = -1;

  // a later frame of a sequence lists only the registers that change, the rest stand as the
  // frame before left them
  case_data    prior;
  bit [11:0]   reg_addr[$];
  bit [31:0]   reg_data[$];
  longint unsigned counts[string];

  function automatic bit read_pairs(string path, ref longint unsigned table_out[string]);
    int fd;
    string line, name;
    longint unsigned value;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "%s %h", name, value) == 2) table_out[name] = value;
    end
    $fclose(fd);
    return 1;
  endfunction

  function automatic bit read_beats(string path, int unsigned expected, ref bit [255:0] beats[]);
    int fd;
    int unsigned count;
    string line;
    bit [255:0] value;
    beats = new[expected];
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    count = 0;
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "%h", value) != 1) continue;
      if (count < expected) beats[count] = value;
      count++;
    end
    $fclose(fd);
    if (count != expected) begin
      tb_fail($sformatf("%s holds %0d beats, layout says %0d", path, count, expected));
      return 0;
    end
    return 1;
  endfunction

  function automatic bit read_regs(string path);
    int fd;
    string line;
    bit [31:0] offset, data;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    reg_addr.delete();
    reg_data.delete();
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "%h %h", offset, data) != 2) continue;
      reg_addr.push_back(offset[11:0]);
      reg_data.push_back(data);
    end
    $fclose(fd);
    return reg_addr.size() > 0;
  endfunction

  // every file must be there; a case that can't be read fails the test
  function automatic bit load(string case_dir, case_data previous = null);
    longint unsigned layout[string];
    dir = case_dir;
    prior = previous;
    if (!read_pairs({dir, "/layout.txt"}, layout)) begin
      tb_fail($sformatf("case %s: layout.txt missing", dir));
      return 0;
    end
    foreach (layout[name]) begin
      case (name)
        "scene_base", "scene_beats", "rgba_base", "rgba_beats",
        "depth_base", "depth_beats", "tiles_x", "tiles_y": ;
        default: begin
          tb_fail($sformatf("case %s: unknown layout entry %s", dir, name));
          return 0;
        end
      endcase
    end
    if (layout.num() != 8) begin
      tb_fail($sformatf("case %s: layout.txt has %0d of 8 entries", dir, layout.num()));
      return 0;
    end
    scene_base  = 40'(layout["scene_base"]);
    rgba_base   = 40'(layout["rgba_base"]);
    depth_base  = 40'(layout["depth_base"]);
    scene_beats = int'(layout["scene_beats"]);
    rgba_beats  = int'(layout["rgba_beats"]);
    depth_beats = int'(layout["depth_beats"]);
    tiles_x     = int'(layout["tiles_x"]);
    tiles_y     = int'(layout["tiles_y"]);
    if (rgba_beats != tiles_x * tiles_y * RGBA_TILE_BEATS || depth_beats != tiles_x * tiles_y * DEPTH_TILE_BEATS) begin
      tb_fail($sformatf("case %s: surface sizes do not match %0dx%0d tiles", dir, tiles_x, tiles_y));
      return 0;
    end
    if (prior != null) scene = prior.scene;
    else if (!read_beats({dir, "/scene.hex"}, scene_beats, scene)) begin
      tb_fail($sformatf("case %s: scene.hex missing or short", dir));
      return 0;
    end
    if (!read_beats({dir, "/expected_rgba.hex"}, rgba_beats, exp_rgba)) begin
      tb_fail($sformatf("case %s: expected_rgba.hex missing or short", dir));
      return 0;
    end
    if (!read_beats({dir, "/expected_depth.hex"}, depth_beats, exp_depth)) begin
      tb_fail($sformatf("case %s: expected_depth.hex missing or short", dir));
      return 0;
    end
    if (!read_regs({dir, "/regs.txt"})) begin
      tb_fail($sformatf("case %s: regs.txt missing or empty", dir));
      return 0;
    end
    if (!read_pairs({dir, "/counts.txt"}, counts)) begin
      tb_fail($sformatf("case %s: counts.txt missing", dir));
      return 0;
    end
    if (!load_hints()) return 0;
    $display("case %s: %0dx%0d tiles, scene %s, color %s, depth %s, %0d register writes",
             dir, tiles_x, tiles_y, hex40(scene_base), hex40(rgba_base), hex40(depth_base),
             reg_addr.size());
    return 1;
  endfunction

  // hint.txt is absent from cases that neither read nor write hints
  function automatic bit load_hints();
    longint unsigned hint[string];
    string needed[$] = '{"hint_base", "hint_beats", "prev_hint_base", "prev_hint_beats", "read", "write"};
    hint_write = 0;
    hint_read = 0;
    if (!read_pairs({dir, "/hint.txt"}, hint)) begin
      if (prior != null) begin
        tb_fail($sformatf("case %s: hint.txt missing from a frame of a sequence", dir));
        return 0;
      end
      return 1;
    end
    if (prior == null) begin
      needed.push_back("frames");
      needed.push_back("preload");
    end
    foreach (needed[i])
      if (!hint.exists(needed[i])) begin
        tb_fail($sformatf("case %s: hint.txt has no %s", dir, needed[i]));
        return 0;
      end
    foreach (hint[name])
      if (!(name inside {"frames", "hint_base", "hint_beats", "prev_hint_base", "prev_hint_beats", "read", "write",
                         "preload", "read_fail_work_tile"})) begin
        tb_fail($sformatf("case %s: unknown hint.txt entry %s", dir, name));
        return 0;
      end
    hint_write     = hint["write"] != 0;
    hint_read      = hint["read"] != 0;
    hint_base      = 40'(hint["hint_base"]);
    prev_hint_base = 40'(hint["prev_hint_base"]);
    frames         = (prior == null) ? int'(hint["frames"]) : 1;
    read_fail_work_tile = hint.exists("read_fail_work_tile") ? int'(hint["read_fail_work_tile"]) : -1;
    if (hint["hint_beats"] != (hint_write ? tiles() : 0) || hint["prev_hint_beats"] != (hint_read ? tiles() : 0)) begin
      tb_fail($sformatf("case %s: hint.txt gives %0d and %0d hint beats for %0d tiles, write %0b read %0b", dir,
                        hint["hint_beats"], hint["prev_hint_beats"], tiles(), hint_write, hint_read));
      return 0;
    end
    if (hint_write && !read_beats({dir, "/expected_hint.hex"}, tiles(), exp_hint)) begin
      tb_fail($sformatf("case %s: expected_hint.hex missing or short", dir));
      return 0;
    end
    if (hint.exists("preload") && hint["preload"] != 0 && !read_beats({dir, "/prev_hint.hex"}, int'(hint["prev_hint_beats"]), prev_hint)) begin
      tb_fail($sformatf("case %s: prev_hint.hex missing or short", dir));
      return 0;
    end
    $display("case %s: hints written %0b at %s, read %0b at %s, %0d preloaded beats, %0d frames", dir, hint_write,
             hex40(hint_base), hint_read, hex40(prev_hint_base), prev_hint.size(), frames);
    return 1;
  endfunction

  function automatic int unsigned tiles();
    return tiles_x * tiles_y;
  endfunction

  // last value the case writes to a register, or the given default
  function automatic bit [31:0] reg_value(bit [11:0] addr, bit [31:0] default_value);
    bit [31:0] value = (prior != null) ? prior.reg_value(addr, default_value) : default_value;
    foreach (reg_addr[i]) if (reg_addr[i] == addr) value = reg_data[i];
    return value;
  endfunction

endclass
