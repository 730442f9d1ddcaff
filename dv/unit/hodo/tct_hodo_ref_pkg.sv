// Hodoscope, multiplicity and calibration reference model

package tct_hodo_ref_pkg;
  import tct_pkg::*;

  localparam int HALVES = 2;
  localparam int LAYERS = 2;
  localparam int MATCH_ENTRIES = 2 * TILES;
  localparam int RANGE_ENTRIES = 4 * TILES;
  localparam int COSMIC_LIMIT = 256;
  localparam int MULT_LIMIT = 16;
  localparam longint TWO_32 = 64'h1_0000_0000;
  localparam longint LFSR_TAPS = 64'h8020_0003;

  // Flag bits of one cluster
  localparam int FLAG_L1 = 0;
  localparam int FLAG_L2 = 1;
  localparam int FLAG_L1L2 = 2;
  localparam int FLAG_L1L2X = 3;

  // Source bits of one frame
  localparam int FIRE_LED = 0;
  localparam int FIRE_COSMIC = 1;
  localparam int FIRE_HODO = 2;
  localparam int FIRE_PULSER = 3;

  // Configuration in force for one frame, tables included
  typedef struct {
    int hit_threshold;
    int tile_threshold;
    int persist;
    bit mult_enable;
    int mult_emin;
    int mult_emax;
    int mult_nmin;
    int mult_window;
    int top_min;
    int bottom_min;
    int total_min;
    bit led_enable;
    bit cosmic_top_enable;
    bit cosmic_bottom_enable;
    bit hodo_top_enable;
    bit hodo_bottom_enable;
    bit pulser_enable;
    bit pulser_random;
    int led_threshold;
    int cosmic_threshold;
    int cosmic_window;
    longint pulser_step;
    int match[MATCH_ENTRIES];
    int xmin[RANGE_ENTRIES];
    int xmax[RANGE_ENTRIES];
  } frame_cfg_t;

  // One cluster as the model sees it
  typedef struct {
    bit valid;
    int energy;
    int nhits;
    int col;
  } ref_cluster_t;

  typedef struct {
    bit [3:0] flags[MAX_CLUSTERS];
    bit [1:0] layer;
  } half_out_t;

  typedef struct {
    half_out_t half[HALVES];
    bit [3:0] fire;
    bit mult_fire;
    int top_sum;
    int bottom_sum;
    logic [63:0] mult_rec;
    logic [63:0] calib_rec;
  } frame_out_t;

  function automatic int signed_field(int value, int width);
    value = value & ((1 << width) - 1);
    if (value >= (1 << (width - 1))) begin
      return value - (1 << width);
    end
    return value;
  endfunction

  function automatic int col_to_x_model(int col);
    if (col < COLS / 2) begin
      return col - COLS / 2;
    end
    return col - COLS / 2 + 1;
  endfunction

  // Configuration from the register fields, as the register block hands them over
  function automatic frame_cfg_t from_fields(cfg_t cfg, int match[MATCH_ENTRIES],
                                             int range_word[RANGE_ENTRIES]);
    frame_cfg_t c;
    c.hit_threshold = int'(cfg.hodo.hit_threshold);
    c.tile_threshold = int'(cfg.hodo.tile_threshold);
    c.persist = int'(cfg.hodo.persist) + 1;
    c.mult_enable = cfg.mult.enable;
    c.mult_emin = int'(cfg.mult.emin);
    c.mult_emax = int'(cfg.mult.emax);
    c.mult_nmin = int'(cfg.mult.nmin);
    c.mult_window = int'(cfg.mult.window);
    if (c.mult_window == 0) c.mult_window = 1;
    if (c.mult_window > MULT_LIMIT) c.mult_window = MULT_LIMIT;
    c.top_min = int'(cfg.mult.top_min);
    c.bottom_min = int'(cfg.mult.bottom_min);
    c.total_min = int'(cfg.mult.total_min);
    c.led_enable = cfg.calib.led_enable;
    c.cosmic_top_enable = cfg.calib.cosmic_top_enable;
    c.cosmic_bottom_enable = cfg.calib.cosmic_bottom_enable;
    c.hodo_top_enable = cfg.calib.hodo_top_enable;
    c.hodo_bottom_enable = cfg.calib.hodo_bottom_enable;
    c.pulser_enable = cfg.calib.pulser_enable;
    c.pulser_random = cfg.calib.pulser_random;
    c.led_threshold = int'(cfg.calib.led_threshold);
    c.cosmic_threshold = int'(cfg.calib.cosmic_threshold);
    c.cosmic_window = int'(cfg.calib.cosmic_window);
    if (c.cosmic_window > COSMIC_LIMIT) c.cosmic_window = COSMIC_LIMIT;
    c.pulser_step = longint'(cfg.calib.pulser_step);
    for (int e = 0; e < MATCH_ENTRIES; e++) begin
      c.match[e] = match[e] & ((1 << TILES) - 1);
    end
    for (int e = 0; e < RANGE_ENTRIES; e++) begin
      c.xmin[e] = signed_field(range_word[e], 6);
      c.xmax[e] = signed_field(range_word[e] >> 8, 6);
    end
    return c;
  endfunction

  // Reset configuration: every register 0 but MULT_EMAX, tables cleared
  function automatic frame_cfg_t reset_cfg();
    cfg_t cfg;
    int match[MATCH_ENTRIES];
    int range_word[RANGE_ENTRIES];
    cfg = '0;
    cfg.mult.emax = '1;
    foreach (match[e]) match[e] = 0;
    foreach (range_word[e]) range_word[e] = 0;
    return from_fields(cfg, match, range_word);
  endfunction

  class hodo_ref;
    // Commits since reset, in request order
    frame_cfg_t commit_cfg[$];
    int commit_frame[$];
    bit commit_restarted[$];

    // Per released frame
    bit released[int];
    bit [NUM_TILES-1:0] hits[int];
    bit align_err[int];
    bit cosmic_top[int];
    bit cosmic_bottom[int];
    bit [3:0] fire[int];

    // Per evaluated frame
    int count_top[int];
    int count_bottom[int];
    frame_out_t result[int];

    longint phase;
    longint lfsr;

    function new();
      clear();
    endfunction

    function void clear();
      commit_cfg.delete();
      commit_frame.delete();
      commit_restarted.delete();
      released.delete();
      hits.delete();
      align_err.delete();
      cosmic_top.delete();
      cosmic_bottom.delete();
      fire.delete();
      count_top.delete();
      count_bottom.delete();
      result.delete();
      phase = 0;
      lfsr  = 1;
    endfunction

    function void commit(int frame, frame_cfg_t cfg);
      commit_cfg.push_back(cfg);
      commit_frame.push_back(frame);
      commit_restarted.push_back(1'b0);
    endfunction

    // Configuration in force for a frame
    function frame_cfg_t cfg_for(int frame);
      frame_cfg_t c;
      c = reset_cfg();
      foreach (commit_frame[i]) begin
        if (frame >= commit_frame[i]) begin
          c = commit_cfg[i];
        end
      end
      return c;
    endfunction

    // Tile values that pass the hit threshold, and the hits they give
    function bit [NUM_TILES-1:0] tile_hits(int tiles[NUM_TILES], frame_cfg_t c);
      bit [NUM_TILES-1:0] hit;
      int value[NUM_TILES];
      for (int i = 0; i < NUM_TILES; i++) begin
        value[i] = (tiles[i] >= 1 && tiles[i] >= c.hit_threshold) ? tiles[i] : 0;
      end
      for (int i = 0; i < NUM_TILES; i++) begin
        int t;
        int left;
        int right;
        t = i % TILES;
        left = (t > 0) ? value[i-1] : 0;
        right = (t < TILES - 1) ? value[i+1] : 0;
        hit[i] = value[i] > 0 && (value[i] >= c.tile_threshold
            || left + value[i] >= c.tile_threshold || value[i] + right >= c.tile_threshold);
      end
      return hit;
    endfunction

    function bit line_passes(int amplitude, int threshold);
      return amplitude >= 1 && amplitude >= threshold;
    endfunction

    // A released frame
    function void release_frame(int frame, int tiles[NUM_TILES], int aux[NUM_AUX], bit err);
      frame_cfg_t c;
      bit restart;
      bit top;
      bit bottom;
      bit near_top;
      bit near_bottom;
      bit cosmic;
      bit pulse;
      longint sum;
      c = cfg_for(frame);
      released[frame] = 1'b1;
      hits[frame] = tile_hits(tiles, c);
      align_err[frame] = err;

      // The pulser restarts at the first released frame at or after each commit frame
      restart = 1'b0;
      foreach (commit_frame[i]) begin
        if (!commit_restarted[i] && frame >= commit_frame[i]) begin
          commit_restarted[i] = 1'b1;
          restart = 1'b1;
        end
      end
      if (restart) begin
        phase = 0;
        lfsr  = 1;
      end
      sum   = phase + c.pulser_step;
      phase = sum % TWO_32;
      lfsr  = (lfsr >> 1) ^ (((lfsr & 1) != 0) ? LFSR_TAPS : 0);
      if (c.pulser_random) begin
        pulse = lfsr < c.pulser_step;
      end else begin
        pulse = sum >= TWO_32;
      end
      pulse = pulse && c.pulser_enable;

      // Cosmic lines against earlier released frames
      top = line_passes(aux[AUX_COSMIC_TOP], c.cosmic_threshold);
      bottom = line_passes(aux[AUX_COSMIC_BOTTOM], c.cosmic_threshold);
      cosmic_top[frame] = top;
      cosmic_bottom[frame] = bottom;
      near_top = top;
      near_bottom = bottom;
      for (int f = frame - c.cosmic_window; f < frame; f++) begin
        if (cosmic_top.exists(f) && cosmic_top[f]) near_top = 1'b1;
        if (cosmic_bottom.exists(f) && cosmic_bottom[f]) near_bottom = 1'b1;
      end
      if (c.cosmic_top_enable && c.cosmic_bottom_enable) begin
        cosmic = (top && near_bottom) || (bottom && near_top);
      end else if (c.cosmic_top_enable) begin
        cosmic = top;
      end else if (c.cosmic_bottom_enable) begin
        cosmic = bottom;
      end else begin
        cosmic = 1'b0;
      end

      fire[frame] = '0;
      fire[frame][FIRE_LED] = c.led_enable && line_passes(aux[AUX_LED], c.led_threshold);
      fire[frame][FIRE_COSMIC] = cosmic;
      fire[frame][FIRE_PULSER] = pulse;
    endfunction

    // Tiles persistent in a frame
    function bit [NUM_TILES-1:0] persistent(int frame);
      bit [NUM_TILES-1:0] tiles;
      frame_cfg_t c;
      c = cfg_for(frame);
      tiles = '0;
      for (int f = frame - c.persist + 1; f <= frame; f++) begin
        if (hits.exists(f)) tiles |= hits[f];
      end
      return tiles;
    endfunction

    // Flags of one half
    function half_out_t half_flags(int frame, int half, ref_cluster_t clusters[MAX_CLUSTERS]);
      half_out_t out;
      bit [NUM_TILES-1:0] tiles;
      frame_cfg_t c;
      c = cfg_for(frame);
      tiles = persistent(frame);
      out.layer = '0;
      for (int t = 0; t < TILES; t++) begin
        if (tiles[(2*half)*TILES+t]) out.layer[0] = 1'b1;
        if (tiles[(2*half+1)*TILES+t]) out.layer[1] = 1'b1;
      end
      for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
        int x;
        out.flags[slot] = '0;
        if (clusters[slot].valid) begin
          x = col_to_x_model(clusters[slot].col);
          out.flags[slot][FLAG_L1] = out.layer[0];
          out.flags[slot][FLAG_L2] = out.layer[1];
          for (int a = 0; a < TILES; a++) begin
            for (int b = 0; b < TILES; b++) begin
              int ea;
              int eb;
              ea = (2 * half) * TILES + a;
              eb = (2 * half + 1) * TILES + b;
              if (tiles[ea] && tiles[eb] && ((c.match[half*TILES+a] >> b) & 1) != 0) begin
                out.flags[slot][FLAG_L1L2] = 1'b1;
                if (x >= c.xmin[ea] && x <= c.xmax[ea] && x >= c.xmin[eb] && x <= c.xmax[eb]) begin
                  out.flags[slot][FLAG_L1L2X] = 1'b1;
                end
              end
            end
          end
        end
      end
      return out;
    endfunction

    function int passing(ref_cluster_t clusters[MAX_CLUSTERS], frame_cfg_t c);
      int count;
      count = 0;
      foreach (clusters[slot]) begin
        if (clusters[slot].valid && clusters[slot].energy >= c.mult_emin
            && clusters[slot].energy <= c.mult_emax && clusters[slot].nhits >= c.mult_nmin) begin
          count++;
        end
      end
      return count;
    endfunction

    // Evaluated frame, both halves
    function frame_out_t evaluate(int frame, ref_cluster_t top[MAX_CLUSTERS],
                                  ref_cluster_t bottom[MAX_CLUSTERS]);
      frame_out_t out;
      frame_cfg_t c;
      int total;
      bit err;
      bit hodo_top;
      bit hodo_bottom;
      c = cfg_for(frame);
      out.half[0] = half_flags(frame, 0, bottom);
      out.half[1] = half_flags(frame, 1, top);

      // Multiplicity over the window
      count_top[frame] = passing(top, c);
      count_bottom[frame] = passing(bottom, c);
      out.top_sum = 0;
      out.bottom_sum = 0;
      for (int f = frame - c.mult_window + 1; f <= frame; f++) begin
        if (count_top.exists(f)) out.top_sum += count_top[f];
        if (count_bottom.exists(f)) out.bottom_sum += count_bottom[f];
      end
      total = out.top_sum + out.bottom_sum;
      out.mult_fire = c.mult_enable && out.top_sum >= c.top_min
          && out.bottom_sum >= c.bottom_min && total >= c.total_min;

      // Calibration sources
      hodo_top = out.half[1].layer == 2'b11;
      hodo_bottom = out.half[0].layer == 2'b11;
      out.fire = fire[frame];
      out.fire[FIRE_HODO] = (c.hodo_top_enable || c.hodo_bottom_enable)
          && (hodo_top || !c.hodo_top_enable) && (hodo_bottom || !c.hodo_bottom_enable);
      err = align_err[frame];

      // Records, from the layouts of the specification
      out.mult_rec = '0;
      if (out.mult_fire) begin
        out.mult_rec[63:55] = 9'h0D6;
        out.mult_rec[54:47] = 8'(total);
        out.mult_rec[46:40] = 7'(out.bottom_sum);
        out.mult_rec[39:33] = 7'(out.top_sum);
        out.mult_rec[31] = err;
        out.mult_rec[25:16] = 10'(frame);
        out.mult_rec[15:0] = 16'(frame);
      end
      out.calib_rec = '0;
      if (out.fire != '0) begin
        out.calib_rec[63:55] = 9'h0D5;
        out.calib_rec[54] = out.fire[FIRE_PULSER];
        out.calib_rec[53] = out.fire[FIRE_HODO];
        out.calib_rec[52] = out.fire[FIRE_COSMIC];
        out.calib_rec[51] = out.fire[FIRE_LED];
        out.calib_rec[50] = hodo_bottom;
        out.calib_rec[49] = hodo_top;
        out.calib_rec[48] = cosmic_bottom[frame];
        out.calib_rec[47] = cosmic_top[frame];
        out.calib_rec[41:32] = 10'(frame);
        out.calib_rec[31] = err;
        out.calib_rec[15:0] = 16'(frame);
      end
      result[frame] = out;
      return out;
    endfunction
  endclass

endpackage
