// Pair reference model

package tct_pair_ref_pkg;
  import tct_pkg::*;

  typedef logic [255:0] wide_t;

  localparam int HALF_BOTTOM = 0;
  localparam int HALF_TOP = 1;
  localparam int WINDOW_LIMIT = 4;

  // One cluster as the pair unit sees it
  typedef struct {
    logic   valid;
    int     energy;
    int     nhits;
    longint sx;
    longint sy;
    int     angle;
    logic   align_err;
  } ref_cluster_t;

  // Clusters of one frame, [half][slot]
  typedef struct {ref_cluster_t cluster[2][MAX_CLUSTERS];} ref_frame_t;

  // Expected output of one frame
  typedef struct {
    frame_t               frame;
    logic [NUM_PAIRS-1:0] fire;
    record_t              rec[NUM_PAIRS];
  } pair_out_t;

  function automatic wide_t magnitude(longint value);
    return (value < 0) ? wide_t'(-value) : wide_t'(value);
  endfunction

  // Energy-distance bit from the integer rule of the specification
  function automatic logic edist_bit(cfg_pair_t p, ref_cluster_t c);
    longint d;
    wide_t  f;
    wide_t  lhs;
    wide_t  rhs;
    d = longint'(p.edist_threshold) - longint'(c.energy);
    if (d <= 0) begin
      return 1'b1;
    end
    f   = wide_t'(p.edist_f);
    lhs = f * f * (magnitude(c.sx) * magnitude(c.sx) + magnitude(c.sy) * magnitude(c.sy));
    rhs = (wide_t'(d) * wide_t'(d) * wide_t'(c.energy) * wide_t'(c.energy)) << 24;
    return lhs >= rhs;
  endfunction

  // Energy-distance cut in floating point, E + R * F >= H with R in mm
  function automatic real edist_margin(cfg_pair_t p, ref_cluster_t c);
    real radius;
    radius = $sqrt(real'(c.sx) * real'(c.sx) + real'(c.sy) * real'(c.sy)) / (16.0 * c.energy);
    return real'(c.energy) + radius * real'(p.edist_f) / 256.0 - real'(p.edist_threshold);
  endfunction

  function automatic logic energy_bit(cfg_pair_t p, ref_cluster_t c);
    return c.energy >= int'(p.emin) && c.energy <= int'(p.emax) && c.nhits >= int'(p.nmin);
  endfunction

  function automatic int abs_int(int value);
    return (value < 0) ? -value : value;
  endfunction

  // Decisions of one pair; returns 1 when the pair passes
  function automatic logic judge(cfg_pair_t p, ref_cluster_t top, ref_cluster_t bottom, int dt,
                                 output pair_cuts_t cuts);
    int   window;
    logic lower_top;
    window = (int'(p.window) > WINDOW_LIMIT) ? WINDOW_LIMIT : int'(p.window);
    lower_top = top.energy <= bottom.energy;
    cuts.energy = energy_bit(p, top) && energy_bit(p, bottom);
    cuts.sum = (top.energy + bottom.energy >= int'(p.sum_min))
        && (top.energy + bottom.energy <= int'(p.sum_max));
    cuts.diff = abs_int(top.energy - bottom.energy) <= int'(p.diff_max);
    cuts.edist = lower_top ? edist_bit(p, top) : edist_bit(p, bottom);
    cuts.coplanar = abs_int(top.angle - bottom.angle) <= int'(p.coplanar_max);
    return cuts.energy && (dt <= window) && (cuts.sum || !p.sum_enable)
        && (cuts.diff || !p.diff_enable) && (cuts.edist || !p.edist_enable)
        && (cuts.coplanar || !p.coplanar_enable);
  endfunction

  class pair_ref;
    cfg_pair_t  active       [NUM_PAIRS];
    logic       switched;
    ref_frame_t history[int];
    int         pairs_formed;
    int         pairs_passed;

    function new();
      reset();
    endfunction

    function void reset();
      cfg_t defaults;
      defaults = cfg_reset();
      foreach (active[i]) begin
        active[i] = defaults.pair[i];
      end
      switched = 1'b0;
      history.delete();
    endfunction

    // Take the new parameters at the first frame at or after C
    function void commit(frame_t frame, logic pending, frame_t commit_frame, cfg_t shadow);
      frame_t distance;
      distance = frame - commit_frame;
      if (!pending) begin
        switched = 1'b0;
      end else if (!switched && !distance[FRAME_W-1]) begin
        switched = 1'b1;
        foreach (active[i]) begin
          active[i] = shadow.pair[i];
        end
      end
    endfunction

    // Every pair of frame t in the order of the specification
    function pair_out_t evaluate(frame_t frame, ref_frame_t current);
      pair_out_t out;
      int        keys[$];

      // Forget frames more than four frames back
      foreach (history[key]) begin
        frame_t age;
        age = frame - frame_t'(key);
        if (age > frame_t'(WINDOW_LIMIT) || age == 0) begin
          keys.push_back(key);
        end
      end
      foreach (keys[i]) begin
        history.delete(keys[i]);
      end

      out.frame = frame;
      out.fire  = '0;
      foreach (out.rec[inst]) begin
        out.rec[inst] = '0;
      end

      for (int inst = 0; inst < NUM_PAIRS; inst++) begin
        logic found;
        found = 1'b0;

        // Top clusters of t with earlier bottom clusters
        for (int j = 0; j < MAX_CLUSTERS; j++) begin
          if (!current.cluster[HALF_TOP][j].valid) continue;
          for (int dt = 1; dt <= WINDOW_LIMIT; dt++) begin
            int key;
            key = int'(frame_t'(frame - frame_t'(dt)));
            if (!history.exists(key)) continue;
            for (int s = 0; s < MAX_CLUSTERS; s++) begin
              ref_cluster_t other;
              other = history[key].cluster[HALF_BOTTOM][s];
              if (other.valid) begin
                try_pair(inst, frame, current.cluster[HALF_TOP][j], other, dt, j, s, found, out);
              end
            end
          end
        end

        // Bottom clusters of t with top clusters of t and earlier
        for (int j = 0; j < MAX_CLUSTERS; j++) begin
          if (!current.cluster[HALF_BOTTOM][j].valid) continue;
          for (int dt = 0; dt <= WINDOW_LIMIT; dt++) begin
            int key;
            key = int'(frame_t'(frame - frame_t'(dt)));
            if (dt > 0 && !history.exists(key)) continue;
            for (int s = 0; s < MAX_CLUSTERS; s++) begin
              ref_cluster_t other;
              if (dt == 0) begin
                other = current.cluster[HALF_TOP][s];
              end else begin
                other = history[key].cluster[HALF_TOP][s];
              end
              if (other.valid) begin
                try_pair(inst, frame, other, current.cluster[HALF_BOTTOM][j], dt, s, j, found, out);
              end
            end
          end
        end
      end

      history[int'(frame)] = current;
      return out;
    endfunction

    function void try_pair(int inst, frame_t frame, ref_cluster_t top, ref_cluster_t bottom, int dt,
                           int top_slot, int bottom_slot, inout logic found, inout pair_out_t out);
      pair_cuts_t cuts;
      logic pass;
      pass = judge(active[inst], top, bottom, dt, cuts);
      if (inst == 0) begin
        pairs_formed++;
      end
      if (!pass) return;
      pairs_passed++;
      if (found || !active[inst].enable) return;
      found = 1'b1;
      out.fire[inst] = 1'b1;
      out.rec[inst] = pair_record(
          3'(inst),
          cuts,
          3'(dt),
          2'(top_slot),
          2'(bottom_slot),
          frame,
          top.align_err || bottom.align_err
      );
    endfunction
  endclass

endpackage
