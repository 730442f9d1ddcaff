// Trigger word reference model

package tct_trig_ref_pkg;
  import tct_pkg::*;

  typedef logic [NUM_SOURCES-1:0] sources_t;

  typedef struct {
    frame_t               frame;
    logic [TRIG_BITS-1:0] word;
    logic                 late;
    int                   latency;
  } word_t;

  // LATENCY set by one commit, for the words of frames C and later
  typedef struct {
    frame_t first;
    int     latency;
  } change_t;

  // Scalers of the unit
  typedef struct {
    logic [COUNTER_W-1:0] raw[TRIG_BITS];
    logic [COUNTER_W-1:0] out[TRIG_BITS];
    logic [COUNTER_W-1:0] late;
    logic [COUNTER_W-1:0] sent;
  } scalers_t;

  function automatic cfg_trig_t reset_trig();
    cfg_trig_t trig;
    for (int b = 0; b < TRIG_BITS; b++) begin
      trig.map[b] = SRC_W'(SRC_NONE);
      trig.prescale[b] = '0;
    end
    return trig;
  endfunction

  class trig_ref;
    cfg_trig_t trig;
    int        latency;
    int        count   [TRIG_BITS];
    scalers_t  live;
    scalers_t  snap;
    change_t   changes [        $];

    function new();
      reset();
    endfunction

    function void clear_scalers(ref scalers_t s);
      for (int b = 0; b < TRIG_BITS; b++) begin
        s.raw[b] = '0;
        s.out[b] = '0;
      end
      s.late = '0;
      s.sent = '0;
    endfunction

    function void reset();
      trig = reset_trig();
      latency = RESET_LATENCY;
      foreach (count[b]) count[b] = 0;
      clear_scalers(live);
      clear_scalers(snap);
      changes.delete();
    endfunction

    // Record the commit frame and LATENCY of a request
    function void request(frame_t first, int new_latency);
      change_t change;
      change.first   = first;
      change.latency = new_latency;
      changes.push_back(change);
      if (changes.size() > 64) void'(changes.pop_front());
    endfunction

    // Frames from one frame to another, signed within half the 16-bit range
    function automatic int distance(frame_t from, frame_t to);
      return int'($signed(frame_t'(to - from)));
    endfunction

    // LATENCY of the words of one frame: that of the last commit at or before it
    function int latency_of(frame_t frame);
      int value;
      value = RESET_LATENCY;
      foreach (changes[i]) begin
        if (distance(changes[i].first, frame) >= 0) value = changes[i].latency;
      end
      return value;
    endfunction

    // Drop the on-time word of frame F when a commit after F makes it due at or after C + LATENCY
    function bit superseded(frame_t frame, int frame_latency);
      foreach (changes[i]) begin
        int ahead;
        ahead = distance(frame, changes[i].first);
        if (ahead > 0 && frame_latency - changes[i].latency >= ahead) return 1'b1;
      end
      return 1'b0;
    endfunction

    // New active copy at frame C
    function void commit(cfg_trig_t new_trig, int new_latency);
      trig = new_trig;
      latency = new_latency;
      foreach (count[b]) count[b] = 0;
    endfunction

    // Word of one released frame, in frame order
    function logic [TRIG_BITS-1:0] finalize(sources_t sources);
      logic [TRIG_BITS-1:0] word;
      word = '0;
      for (int b = 0; b < TRIG_BITS; b++) begin
        logic source;
        source = (int'(trig.map[b]) < NUM_SOURCES) ? sources[trig.map[b]] : 1'b0;
        if (source) live.raw[b]++;
        if (source && trig.prescale[b] != 0) begin
          count[b]++;
          if (count[b] == int'(trig.prescale[b])) begin
            word[b]  = 1'b1;
            count[b] = 0;
          end
        end
        if (word[b]) live.out[b]++;
      end
      return word;
    endfunction

    function void monitor(logic snapshot, logic clear);
      if (snapshot) snap = live;
      if (clear) clear_scalers(live);
    endfunction

    // Snapshot value at a monitor address, 0 when not a trigger scaler
    function logic [COUNTER_W-1:0] read(logic [APB_ADDR_W-1:0] addr);
      int offset;
      offset = int'(addr) - int'(MON_TRIG_BASE);
      if (offset >= 0 && offset < 4 * TRIG_BITS && offset % 4 == 0) return snap.raw[offset/4];
      if (offset >= 'h80 && offset < 'h80 + 4 * TRIG_BITS && offset % 4 == 0) begin
        return snap.out[(offset-'h80)/4];
      end
      if (offset == 'h100) return snap.late;
      if (offset == 'h104) return snap.sent;
      return '0;
    endfunction
  endclass

endpackage
