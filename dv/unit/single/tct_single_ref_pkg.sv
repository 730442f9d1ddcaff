// Singles reference model

package tct_single_ref_pkg;
  import tct_pkg::*;

  typedef logic signed [79:0] wide_t;

  localparam int E_MAX = (1 << SUM_W) - 1;

  // Expected output of one half-frame
  typedef struct {
    frame_t                 frame;
    logic                   top;
    logic [NUM_SINGLES-1:0] fire;
    record_t                rec[NUM_SINGLES];
  } single_out_t;

  // Signed column number X, without zero
  function automatic int col_to_x_ref(int col);
    if (col < HALF_COLS) begin
      return col - HALF_COLS;
    end
    return col - HALF_COLS + 1;
  endfunction

  function automatic int x_to_col(int x);
    if (x < 0) begin
      return x + HALF_COLS;
    end
    return x + HALF_COLS - 1;
  endfunction

  // Exact threshold polynomial P(x) in units of 2^-16 MeV
  function automatic wide_t poly(logic [3:0][COEF_W-1:0] coef, int x);
    wide_t acc;
    wide_t xw;
    xw  = wide_t'(x);
    acc = wide_t'($signed(coef[3]));
    acc = acc * xw + wide_t'($signed(coef[2]));
    acc = acc * xw + wide_t'($signed(coef[1]));
    acc = acc * xw + wide_t'($signed(coef[0]));
    return acc;
  endfunction

  // Smallest energy that passes cut 3, unclamped
  function automatic wide_t pde_threshold(logic [3:0][COEF_W-1:0] coef, int x);
    wide_t p;
    wide_t q;
    p = poly(coef, x);
    q = p / 65536;
    if (q * 65536 < p) begin
      q = q + 1;
    end
    return q;
  endfunction

  function automatic cfg_single_t reset_single();
    cfg_single_t p;
    p = '0;
    p.emax = '1;
    p.xmin = -6'sd32;
    return p;
  endfunction

  class single_ref;
    cfg_single_t active[NUM_SINGLES];

    function new();
      reset();
    endfunction

    function void reset();
      foreach (active[i]) begin
        active[i] = reset_single();
      end
    endfunction

    // Decisions of one cluster under one parameter set
    static function single_cuts_t decide(cfg_single_t p, cluster_t c);
      single_cuts_t cuts;
      int x;
      wide_t lhs;
      x = col_to_x_ref(int'(c.col));
      lhs = wide_t'({1'b0, c.energy}) * 65536;
      cuts = '0;
      cuts.emin = c.energy >= p.emin;
      cuts.emax = c.energy <= p.emax;
      cuts.nmin = c.nhits >= p.nmin;
      cuts.xmin = x >= int'($signed(p.xmin));
      cuts.pde = lhs >= poly(p.pde, x);
      return cuts;
    endfunction

    static function logic passes(cfg_single_t p, single_cuts_t cuts);
      logic pass;
      pass = cuts.emin && cuts.emax && cuts.nmin;
      if (p.xmin_enable && !cuts.xmin) pass = 1'b0;
      if (p.pde_enable && !cuts.pde) pass = 1'b0;
      if (p.l1_enable && !cuts.l1) pass = 1'b0;
      if (p.l2_enable && !cuts.l2) pass = 1'b0;
      if (p.l1l2_enable && !cuts.l1l2) pass = 1'b0;
      if (p.l1l2x_enable && !cuts.l1l2x) pass = 1'b0;
      return pass;
    endfunction

    static function record_t make_record(int instance_id, logic top, single_cuts_t cuts, int slot,
                                         frame_t frame, logic align_err);
      record_t word;
      word = '0;
      word[63:55] = 9'h0D3;
      word[54:52] = 3'(instance_id);
      word[51] = top;
      word[50] = cuts.l1l2x;
      word[49] = cuts.l1l2;
      word[48] = cuts.l2;
      word[47] = cuts.l1;
      word[46] = cuts.pde;
      word[45] = cuts.xmin;
      word[44] = cuts.nmin;
      word[43] = cuts.emax;
      word[42] = cuts.emin;
      word[41:32] = frame[9:0];
      word[31] = align_err;
      word[17:16] = 2'(slot);
      word[15:0] = frame;
      return word;
    endfunction

    // Evaluate one half-frame under the active copy
    function single_out_t evaluate(frame_t frame, logic top, logic [MAX_CLUSTERS-1:0] valid,
                                   cluster_t clusters[MAX_CLUSTERS]);
      single_out_t out;
      out.frame = frame;
      out.top   = top;
      out.fire  = '0;
      foreach (out.rec[i]) begin
        out.rec[i] = '0;
      end
      for (int i = 0; i < NUM_SINGLES; i++) begin
        if (!active[i].enable) continue;
        for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
          single_cuts_t cuts;
          if (!valid[slot]) continue;
          cuts = decide(active[i], clusters[slot]);
          if (passes(active[i], cuts)) begin
            out.fire[i] = 1'b1;
            out.rec[i]  = make_record(i, top, cuts, slot, frame, clusters[slot].align_err);
            break;
          end
        end
      end
      return out;
    endfunction
  endclass

endpackage
