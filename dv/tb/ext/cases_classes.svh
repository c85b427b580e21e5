  // one layer case written by the case generator, tensors in ONNX order
  class mnt_case;
    string path;
    string name;
    int r = -1;
    int stride = -1;
    int pad_top = -1;
    int pad_left = -1;
    int c = -1;
    int k = -1;
    int h_in = -1;
    int w_in = -1;
    int h_out = -1;
    int w_out = -1;
    byte inp[];
    byte wgt[];
    int acc[];

    function new(string path);
      this.path = path;
      name = path;
    endfunction

    function byte in_at(int ch, int y, int x);
      return inp[(ch*h_in+y)*w_in+x];
    endfunction

    function byte wgt_at(int ky, int kx, int ch, int oc);
      return wgt[((oc*c+ch)*r+ky)*r+kx];
    endfunction

    function int acc_at(int oc, int oy, int ox);
      return acc[(oc*h_out+oy)*w_out+ox];
    endfunction

    // eight bytes a token, the first byte in the leading digits
    static function string read_bytes(int fd, int count, ref byte values[]);
      bit [63:0] token;
      int used;
      values = new[count];
      for (int i = 0; i < count; i += 8) begin
        used = count - i < 8 ? count - i : 8;
        if ($fscanf(fd, "%h", token) != 1) return $sformatf("byte section ends before %0d values", count);
        for (int j = 0; j < used; j++) values[i+j] = token[8*(used-1-j)+:8];
      end
      return "";
    endfunction

    static function string read_words(int fd, int count, ref int values[]);
      bit [63:0] token;
      values = new[count];
      for (int i = 0; i < count; i++) begin
        if ($fscanf(fd, "%h", token) != 1) return $sformatf("word section ends before %0d values", count);
        values[i] = token[31:0];
      end
      return "";
    endfunction

    function string parse(int fd);
      string key;
      string err;
      int value;
      forever begin
        if ($fscanf(fd, "%s", key) != 1) return "no end line";
        if (key == "end") return "";
        if (key == "name") begin
          if ($fscanf(fd, "%s", name) != 1) return "no name";
          continue;
        end
        if ($fscanf(fd, "%d", value) != 1) return {"no value for ", key};
        err = "";
        if (key == "r") r = value;
        else if (key == "stride") stride = value;
        else if (key == "pad_top") pad_top = value;
        else if (key == "pad_left") pad_left = value;
        else if (key == "c") c = value;
        else if (key == "k") k = value;
        else if (key == "h_in") h_in = value;
        else if (key == "w_in") w_in = value;
        else if (key == "h_out") h_out = value;
        else if (key == "w_out") w_out = value;
        else if (key == "input") err = read_bytes(fd, value, inp);
        else if (key == "weight") err = read_bytes(fd, value, wgt);
        else if (key == "acc") err = read_words(fd, value, acc);
        else err = {"unknown key ", key};
        if (err != "") return err;
      end
    endfunction

    // an empty string when the file is complete and consistent
    function string read();
      int fd;
      string header;
      string err;
      fd = $fopen(path, "r");
      if (fd == 0) return "cannot open the file";
      void'($fgets(header, fd));
      err = parse(fd);
      $fclose(fd);
      if (err != "") return err;
      if (!(r inside {1, 3, 5, 7}) || !(stride inside {1, 2}))
        return $sformatf("kernel %0d or stride %0d", r, stride);
      if (pad_top < 0 || pad_top > 7 || pad_left < 0 || pad_left > 7)
        return $sformatf("padding %0d/%0d does not fit the descriptor", pad_top, pad_left);
      if (c < 1 || k < 1 || h_in < 1 || w_in < 1 || h_out < 1 || w_out < 1)
        return "geometry incomplete";
      if (inp.size() != c * h_in * w_in || wgt.size() != k * c * r * r ||
          acc.size() != k * h_out * w_out)
        return $sformatf("tensor sizes %0d, %0d, %0d do not match the geometry", inp.size(),
                         wgt.size(), acc.size());
      return "";
    endfunction

    // the first broken validation rule at array dimension n, empty when legal
    function string limit(int n, int sp_words);
      int cg;
      cg = (c + n - 1) / n;
      if (c > prm::CH_MAX || k > prm::CH_MAX) return "C or K above 2048";
      if (cg * r * r > prm::PASS_MAX)
        return $sformatf("P = %0d is above %0d", cg * r * r, prm::PASS_MAX);
      if (h_in > prm::DIM_MAX || w_in > prm::DIM_MAX || h_out > prm::DIM_MAX ||
          w_out > prm::DIM_MAX)
        return "a size above 512";
      if (cg * h_in * w_in > sp_words)
        return $sformatf("CG x H_IN x W_IN = %0d words, the scratchpad holds %0d", cg * h_in * w_in,
                         sp_words);
      if (pad_top > r - 1 || pad_left > r - 1) return "padding above R - 1";
      return "";
    endfunction

    static function string trim(string text);
      int first, last;
      first = 0;
      last  = text.len() - 1;
      while (first <= last && (text[first] == " " || text[first] == "\t")) first++;
      while (last >= first && (text[last] == " " || text[last] == "\t" || text[last] == "\n" ||
                               text[last] == "\r"))
        last--;
      return first > last ? "" : text.substr(first, last);
    endfunction

    static function string folder_of(string path);
      for (int i = path.len() - 1; i >= 0; i--) if (path[i] == "/") return path.substr(0, i);
      return "";
    endfunction

    // case file names of a list, comment lines skipped
    static function void read_list(string path, ref string files[$]);
      int fd;
      string line;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        mnt_report::error($sformatf("cannot open the case list %s", path));
        return;
      end
      while ($fgets(line, fd) != 0) begin
        line = trim(line);
        if (line.len() == 0 || line[0] == "#") continue;
        files.push_back({folder_of(path), line});
      end
      $fclose(fd);
    endfunction

    function string str();
      return $sformatf("%s: R=%0d s=%0d pad=%0d/%0d C=%0d K=%0d in=%0dx%0d out=%0dx%0d", name, r,
                       stride, pad_top, pad_left, c, k, h_in, w_in, h_out, w_out);
    endfunction
  endclass

  // layer shapes over the whole legal descriptor space, kept within a budget of simulated work
  class mnt_wide_draw;
    int n;
    int sp_words;
    longint max_cycles;
    longint max_macs;
    string shape;

    function new(int n, int sp_words);
      this.n = n;
      this.sp_words = sp_words;
      max_cycles = n == 8 ? 150_000 : 250_000;
      max_macs = n == 8 ? 3_000_000 : 6_000_000;
    endfunction

    static function int min2(int a, int b);
      return a < b ? a : b;
    endfunction

    // a channel count that needs exactly the given number of groups, mostly not a multiple of N
    function int channels(mnt_rng rng, int groups);
      int pick;
      pick = rng.below(8);
      if (pick < 2) return groups * n;
      if (pick == 2) return (groups - 1) * n + 1;
      return (groups - 1) * n + rng.range(1, n - 1);
    endfunction

    // around the natural size, sometimes cropped, sometimes reaching past the input
    function int out_size(mnt_layer_cfg cfg, mnt_rng rng, int in, int pad, int wide);
      int natural, size, pick;
      natural = cfg.natural(in, pad);
      pick = rng.below(20);
      if (pick < 12) size = natural + rng.range(-1, 1);
      else if (pick < 15) size = rng.range(1, natural);
      else if (pick < 19) size = natural + rng.range(2, cfg.r() + 2);
      else size = natural + rng.range(0, wide);
      if (size < 1) size = 1;
      if (size > prm::DIM_MAX) size = prm::DIM_MAX;
      return size;
    endfunction

    // array cycles with a margin for loads and writes
    function longint cycles(mnt_layer_cfg cfg);
      longint tile_cycles;
      tile_cycles = cfg.passes() * (min2(cfg.npix(), 8 * n) + prm::PASS_MIN_PERIOD + 8);
      return cfg.kg() * cfg.tiles() * tile_cycles + cfg.kg() * cfg.passes() * n +
          cfg.cg() * cfg.h_in * cfg.w_in + cfg.kg() * cfg.npix() * (cfg.raw ? 4 : 1);
    endfunction

    function longint macs(mnt_layer_cfg cfg);
      return longint'(cfg.k) * cfg.npix() * cfg.r() * cfg.r() * cfg.c;
    endfunction

    function void try_shape(mnt_layer_cfg cfg, mnt_rng rng);
      int pick, r, cg_max, cg, kg, words;
      cfg.ksize = rng.below(4);
      cfg.stride2 = rng.percent(40);
      r = cfg.r();
      cfg.pad_top = rng.range(0, r - 1);
      cfg.pad_left = rng.range(0, r - 1);
      cg_max = prm::PASS_MAX / (r * r);
      pick = rng.below(100);
      if (pick < 35) begin
        shape = "general";
        cg = rng.range(1, min2(cg_max, 4));
        kg = rng.range(1, 4);
        cfg.h_in = rng.range(1, 32);
        cfg.w_in = rng.range(1, 32);
      end else if (pick < 50) begin
        shape = "deep";
        cg = rng.percent(60) ? cg_max : rng.range((cg_max + 1) / 2, cg_max);
        kg = rng.range(1, 2);
        cfg.h_in = rng.range(1, 12);
        cfg.w_in = rng.range(1, 12);
      end else if (pick < 62) begin
        shape = "many k-groups";
        cg = rng.range(1, min2(cg_max, 2));
        kg = rng.percent(20) ? rng.range(1, prm::CH_MAX / n) : rng.range(5, 24);
        cfg.h_in = rng.range(1, 5);
        cfg.w_in = rng.range(1, 5);
      end else if (pick < 77) begin
        shape = "strip";
        cg = rng.range(1, min2(cg_max, 2));
        kg = rng.range(1, 2);
        cfg.h_in = rng.range(1, 3);
        cfg.w_in = rng.range(16, prm::DIM_MAX);
        if (rng.percent(40)) begin
          cfg.h_in = cfg.w_in;
          cfg.w_in = rng.range(1, 3);
        end
      end else if (pick < 90) begin
        shape = "full scratchpad";
        cg = rng.range(1, min2(cg_max, 4));
        kg = rng.range(1, 2);
        words = sp_words / cg;
        cfg.h_in = rng.range(1, min2(words, prm::DIM_MAX));
        if (rng.percent(50)) cfg.h_in = 1 << rng.below($clog2(min2(words, prm::DIM_MAX) + 1));
        if (words / cfg.h_in > prm::DIM_MAX) cfg.h_in = (words + prm::DIM_MAX - 1) / prm::DIM_MAX;
        cfg.w_in = min2(words / cfg.h_in, prm::DIM_MAX);
      end else begin
        shape = "one pixel";
        cg = rng.range(1, cg_max);
        kg = rng.range(1, 6);
        cfg.h_in = rng.range(1, r);
        cfg.w_in = rng.range(1, r);
      end
      while (cg * cfg.h_in * cfg.w_in > sp_words) begin
        if (cfg.h_in > cfg.w_in) cfg.h_in--;
        else cfg.w_in--;
      end
      cfg.c = channels(rng, cg);
      cfg.k = channels(rng, kg);
      cfg.raw = rng.percent(30);
      cfg.relu = rng.percent(50);
      if (shape == "one pixel") begin
        cfg.h_out = 1;
        cfg.w_out = 1;
      end else begin
        cfg.h_out = out_size(cfg, rng, cfg.h_in, cfg.pad_top, shape == "strip" ? 64 : 4);
        cfg.w_out = out_size(cfg, rng, cfg.w_in, cfg.pad_left, shape == "strip" ? 64 : 4);
      end
    endfunction

    // the first draw within the budget, else the last draw cut down to fit
    function void draw(mnt_layer_cfg cfg, mnt_rng rng);
      for (int i = 0; i < 50; i++) begin
        try_shape(cfg, rng);
        if (cycles(cfg) <= max_cycles && macs(cfg) <= max_macs) return;
      end
      shape = {shape, ", cut down"};
      while (cycles(cfg) > max_cycles || macs(cfg) > max_macs) begin
        if (cfg.h_out > 1 || cfg.w_out > 1) begin
          if (cfg.h_out >= cfg.w_out) cfg.h_out = (cfg.h_out + 1) / 2;
          else cfg.w_out = (cfg.w_out + 1) / 2;
        end else if (cfg.k > 1) cfg.k = (cfg.k + 1) / 2;
        else cfg.c = (cfg.c + 1) / 2;
      end
    endfunction
  endclass
