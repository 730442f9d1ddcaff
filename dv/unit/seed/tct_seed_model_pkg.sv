// Cluster finder reference model

package tct_seed_model_pkg;

  import tct_pkg::*;

  class frame_hits;
    int energy[NUM_XTALS];
    bit err;

    function new();
      foreach (energy[index]) energy[index] = 0;
      err = 1'b0;
    endfunction
  endclass

  class half_result;
    longint frame;
    bit top;
    bit err;
    int window;
    int seeds;
    bit seed[HALF_XTALS];
    int total[HALF_XTALS];
    int nhits[HALF_XTALS];
    int colsum[HALF_XTALS][3];
    int rowsum[HALF_XTALS][3];
  endclass

  class seed_model;
    frame_hits history[longint];
    int window;
    int threshold;
    int next_window;
    int next_threshold;
    bit pending;
    longint commit_frame;
    longint overflow_seeds[2];
    longint overflow_frames;

    function new();
      reset();
    endfunction

    // Apply the register reset values
    function void reset();
      history.delete();
      window = 4;
      threshold = 100;
      pending = 1'b0;
      overflow_seeds[0] = 0;
      overflow_seeds[1] = 0;
      overflow_frames = 0;
    endfunction

    function void clear_counters();
      overflow_seeds[0] = 0;
      overflow_seeds[1] = 0;
      overflow_frames   = 0;
    endfunction

    function void request_commit(longint frame, int new_window, int new_threshold);
      pending = 1'b1;
      commit_frame = frame;
      next_window = new_window;
      next_threshold = new_threshold;
    endfunction

    function void release_frame(longint frame, frame_hits hits);
      history[frame] = hits;
    endfunction

    // Energy of one crystal, empty beyond the edges, across the gap and in unreleased frames
    function int energy_at(int col, int row, bit top, longint frame);
      int low_row;
      low_row = top ? HALF_ROWS : 0;
      if (col < 0 || col >= COLS) return 0;
      if (row < low_row || row >= low_row + HALF_ROWS) return 0;
      if (!history.exists(frame)) return 0;
      return history[frame].energy[col*ROWS+row];
    endfunction

    // Compare two hit keys, larger energy, then earlier frame, then lower index
    static function bit beats(int energy_a, longint frame_a, int index_a, int energy_b,
                              longint frame_b, int index_b);
      if (energy_a != energy_b) return energy_a > energy_b;
      if (frame_a != frame_b) return frame_a < frame_b;
      return index_a < index_b;
    endfunction

    // Evaluate one half of candidate frame t
    function half_result evaluate(longint t, bit top);
      half_result result;
      int k;
      int low_row;

      if (pending && t >= commit_frame) begin
        window = next_window;
        threshold = next_threshold;
        pending = 1'b0;
      end
      k = (window > 4) ? 4 : window;
      low_row = top ? HALF_ROWS : 0;

      result = new();
      result.frame = t;
      result.top = top;
      result.window = k;
      result.seeds = 0;
      result.err = 1'b0;
      for (longint f = t - k; f <= t + k; f++) begin
        if (history.exists(f) && history[f].err) result.err = 1'b1;
      end

      for (int col = 0; col < COLS; col++) begin
        for (int half_row = 0; half_row < HALF_ROWS; half_row++) begin
          int row;
          int index;
          int position;
          int own;
          bit is_seed;
          row = low_row + half_row;
          index = col * ROWS + row;
          position = col * HALF_ROWS + half_row;
          own = energy_at(col, row, top, t);
          is_seed = (own > 0) && (own >= threshold);
          result.total[position] = 0;
          result.nhits[position] = 0;
          for (int i = 0; i < 3; i++) begin
            result.colsum[position][i] = 0;
            result.rowsum[position][i] = 0;
          end

          // Best hit of each crystal in the 3x3 window
          for (int dc = -1; dc <= 1; dc++) begin
            for (int dr = -1; dr <= 1; dr++) begin
              int best;
              best = 0;
              for (longint f = t - k; f <= t + k; f++) begin
                int other;
                other = energy_at(col + dc, row + dr, top, f);
                if (other == 0) continue;
                if (other > best) best = other;
                if (!(dc == 0 && dr == 0 && f == t) && beats(
                        other, f, (col + dc) * ROWS + row + dr, own, t, index
                    )) begin
                  is_seed = 1'b0;
                end
              end
              if (best > 0) begin
                result.total[position] += best;
                result.nhits[position] += 1;
                result.colsum[position][dc+1] += best;
                result.rowsum[position][dr+1] += best;
              end
            end
          end

          result.seed[position] = is_seed;
          if (is_seed) result.seeds++;
        end
      end

      // Count seeds beyond the four that compact keeps
      if (result.seeds > MAX_CLUSTERS) begin
        overflow_seeds[top] += result.seeds - MAX_CLUSTERS;
        overflow_frames += 1;
      end
      return result;
    endfunction
  endclass

endpackage
