// Top-level testbench package

package tct_tb_pkg;

  import tct_pkg::*;

  // Checked items
  typedef enum int {
    ITEM_TRIGGER,
    ITEM_EVENT,
    ITEM_APB,
    ITEM_COUNTER,
    ITEM_PORT,
    ITEM_INPUT,
    ITEM_RUN,
    ITEM_POSITION
  } item_e;

  localparam int NUM_ITEM_KINDS = 8;

  int passed_count[NUM_ITEM_KINDS];
  int failed_count[NUM_ITEM_KINDS];

  function automatic string item_name(item_e kind);
    case (kind)
      ITEM_TRIGGER: return "trigger";
      ITEM_EVENT: return "event";
      ITEM_APB: return "apb";
      ITEM_COUNTER: return "counter";
      ITEM_PORT: return "port";
      ITEM_INPUT: return "input";
      ITEM_POSITION: return "position";
      default: return "run";
    endcase
  endfunction

  function automatic void item_pass(item_e kind);
    passed_count[kind]++;
  endfunction

  function automatic void item_fail(item_e kind, string message);
    failed_count[kind]++;
    $display("error: %s: %s", item_name(kind), message);
  endfunction

  function automatic int total_passed();
    int sum = 0;
    foreach (passed_count[i]) sum += passed_count[i];
    return sum;
  endfunction

  function automatic int total_failed();
    int sum = 0;
    foreach (failed_count[i]) sum += failed_count[i];
    return sum;
  endfunction

  function automatic string tally_text();
    string text = "";
    for (int kind = 0; kind < NUM_ITEM_KINDS; kind++) begin
      if (kind > 0) text = {text, ", "};
      text = {
        text,
        $sformatf("%s %0d/%0d", item_name(item_e'(kind)), passed_count[kind], failed_count[kind])
      };
    end
    return text;
  endfunction

  // Locate a stimulus or expected file from +dir
  function automatic string input_path(string name);
    string dir;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    return {dir, "/", name};
  endfunction

  // Parse a decimal field, with an optional sign
  function automatic bit parse_dec(string text, output longint value);
    int start = 0;
    bit negative = 1'b0;
    value = 0;
    if (text.len() == 0) return 1'b0;
    if (text[0] == "-") begin
      negative = 1'b1;
      start = 1;
      if (text.len() == 1) return 1'b0;
    end
    for (int i = start; i < text.len(); i++) begin
      if (text[i] < "0" || text[i] > "9") return 1'b0;
      value = value * 10 + longint'(text[i]) - 48;
    end
    if (negative) value = -value;
    return 1'b1;
  endfunction

  // Parse a hex field of at most 16 digits, without prefix
  function automatic bit parse_hex(string text, output logic [63:0] value);
    logic [3:0] digit;
    value = '0;
    if (text.len() == 0 || text.len() > 16) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] >= "0" && text[i] <= "9") digit = 4'(int'(text[i]) - 48);
      else if (text[i] >= "a" && text[i] <= "f") digit = 4'(int'(text[i]) - 87);
      else if (text[i] >= "A" && text[i] <= "F") digit = 4'(int'(text[i]) - 55);
      else return 1'b0;
      value = {value[59:0], digit};
    end
    return 1'b1;
  endfunction

  // Parse a decimal fraction such as -12.345678901
  function automatic bit parse_real(string text, output real value);
    bit digits = 1'b0;
    value = 0.0;
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] >= "0" && text[i] <= "9") digits = 1'b1;
      else if (!(text[i] == "." || (i == 0 && text[i] == "-"))) return 1'b0;
    end
    if (!digits) return 1'b0;
    value = text.atoreal();
    return 1'b1;
  endfunction

  // Line reader for the test files
  class text_reader;
    string path;
    int handle;
    int line_number;
    string fields[$];

    function new(string name);
      path = input_path(name);
      line_number = 0;
      handle = $fopen(path, "r");
      if (handle == 0) item_fail(ITEM_INPUT, $sformatf("cannot open %s", path));
    endfunction

    function bit is_open();
      return handle != 0;
    endfunction

    // Split a line at spaces and tabs
    function void split(string line);
      string field = "";
      fields.delete();
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == 8'd13) begin
          if (field.len() > 0) fields.push_back(field);
          field = "";
        end else begin
          field = {field, string'(line[i])};
        end
      end
      if (field.len() > 0) fields.push_back(field);
    endfunction

    // Read the next line that holds data, 0 at the end of the file
    function bit next();
      string line;
      if (handle == 0) return 1'b0;
      forever begin
        if ($fgets(line, handle) == 0) break;
        line_number++;
        split(line);
        if (fields.size() == 0) continue;
        if (fields[0][0] == "#") continue;
        return 1'b1;
      end
      $fclose(handle);
      handle = 0;
      return 1'b0;
    endfunction

    function string where();
      return $sformatf("%s line %0d", path, line_number);
    endfunction

    function void reject(string reason);
      item_fail(ITEM_INPUT, $sformatf("%s: %s", where(), reason));
    endfunction

    // Field accessors that report malformed text
    function bit dec_field(int index, output longint value);
      value = 0;
      if (index >= fields.size() || !parse_dec(fields[index], value)) begin
        reject($sformatf("field %0d is not a decimal number", index + 1));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit hex_field(int index, output logic [63:0] value);
      value = '0;
      if (index >= fields.size() || !parse_hex(fields[index], value)) begin
        reject($sformatf("field %0d is not a hex number", index + 1));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit real_field(int index, output real value);
      value = 0.0;
      if (index >= fields.size() || !parse_real(fields[index], value)) begin
        reject($sformatf("field %0d is not a decimal fraction", index + 1));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit expect_fields(int count);
      if (fields.size() != count) begin
        reject($sformatf("%0d fields, expected %0d", fields.size(), count));
        return 1'b0;
      end
      return 1'b1;
    endfunction
  endclass

  // Source of the L1 accepts, from the key ACCEPTS of params.txt
  typedef enum int {
    ACCEPTS_FILE,
    ACCEPTS_RECORD,
    ACCEPTS_BUSY
  } accepts_e;

  function automatic bit accepts_key_value(string text, output accepts_e mode);
    mode = ACCEPTS_FILE;
    case (text)
      "FILE":   mode = ACCEPTS_FILE;
      "RECORD": mode = ACCEPTS_RECORD;
      "BUSY":   mode = ACCEPTS_BUSY;
      default:  return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Look up one key of params.txt, quietly, because tb_top reports every malformed line
  function automatic bit param_text(string key, output string text);
    int handle;
    string line;
    string name;
    string value;
    text   = "";
    handle = $fopen(input_path("params.txt"), "r");
    if (handle == 0) return 1'b0;
    while ($fgets(
        line, handle
    ) != 0) begin
      if ($sscanf(line, "%s %s", name, value) == 2 && name == key) begin
        text = value;
        $fclose(handle);
        return 1'b1;
      end
    end
    $fclose(handle);
    return 1'b0;
  endfunction

  function automatic accepts_e accepts_mode();
    string text;
    accepts_e mode;
    if (!param_text("ACCEPTS", text) || !accepts_key_value(text, mode)) return ACCEPTS_FILE;
    return mode;
  endfunction

  // Write records into the folder the simulator runs in, not +dir, because coverage runs read the
  // same stimulus folder at the same time
  function automatic int open_record(string name);
    int handle = $fopen(name, "w");
    if (handle == 0) item_fail(ITEM_INPUT, $sformatf("cannot write %s", name));
    return handle;
  endfunction

  // Timed pulse with a frame number, for sync.txt and l1a.txt
  typedef struct {
    int cycle;
    logic [FRAME_W-1:0] frame;
  } pulse_t;

  // Trigger word expected on the supervisor port
  typedef struct {
    int cycle;
    logic [FRAME_W-1:0] frame;
    logic [TRIG_BITS-1:0] word;
    logic late;
  } trigger_t;

  class trigger_checker;
    trigger_t expected[$];
    int horizon;
    int extra_words;

    function new();
      extra_words = 0;
      horizon = 0;
    endfunction

    function void load(int run_cycles);
      text_reader reader = new("expect_trig.txt");
      trigger_t entry;
      longint value;
      logic [63:0] hex;
      horizon = run_cycles;
      while (reader.next()) begin
        if (!reader.expect_fields(4)) continue;
        if (!reader.dec_field(0, value)) continue;
        entry.cycle = int'(value);
        if (!reader.dec_field(1, value)) continue;
        entry.frame = FRAME_W'(value);
        if (!reader.hex_field(2, hex)) continue;
        entry.word = hex[TRIG_BITS-1:0];
        if (!reader.dec_field(3, value)) continue;
        entry.late = value[0];
        if (value > 1 || value < 0) reader.reject("late flag is not 0 or 1");
        if (expected.size() > 0 && entry.cycle <= expected[$].cycle) begin
          reader.reject("cycles do not increase");
        end
        expected.push_back(entry);
        if (entry.cycle + 1 > horizon) horizon = entry.cycle + 1;
      end
      $display("trigger: %0d expected words, checked up to cycle %0d", expected.size(), horizon);
    endfunction

    // Report every expected word whose cycle has passed
    function void flush(int cycle);
      while (expected.size() > 0 && expected[0].cycle < cycle) begin
        item_fail(ITEM_TRIGGER, $sformatf(
                  "cycle %0d: missing word %08h of frame %0d",
                  expected[0].cycle,
                  expected[0].word,
                  expected[0].frame
                  ));
        void'(expected.pop_front());
      end
    endfunction

    function void sample (int cycle, logic valid, logic [FRAME_W-1:0] frame,
                          logic [TRIG_BITS-1:0] word, logic late);
      trigger_t entry;
      if (cycle >= horizon) return;
      flush(cycle);
      if (expected.size() > 0 && expected[0].cycle == cycle) begin
        entry = expected.pop_front();
        if (valid !== 1'b1) begin
          item_fail(ITEM_TRIGGER, $sformatf(
                    "cycle %0d: missing word %08h of frame %0d", cycle, entry.word, entry.frame));
        end else if (frame !== entry.frame || word !== entry.word || late !== entry.late) begin
          item_fail(ITEM_TRIGGER, $sformatf(
                    "cycle %0d: frame %0d word %08h late %b, expected frame %0d word %08h late %b",
                    cycle,
                    frame,
                    word,
                    late,
                    entry.frame,
                    entry.word,
                    entry.late
                    ));
        end else begin
          item_pass(ITEM_TRIGGER);
        end
      end else if (valid !== 1'b0) begin
        extra_words++;
        item_fail(ITEM_TRIGGER, $sformatf(
                  "cycle %0d: unexpected word %08h of frame %0d late %b", cycle, word, frame, late
                  ));
      end
    endfunction

    function bit done(int cycle);
      return cycle >= horizon;
    endfunction

    function void finish();
      flush(horizon + 1);
      foreach (expected[i]) begin
        item_fail(ITEM_TRIGGER, $sformatf(
                  "cycle %0d: word %08h of frame %0d was never checked",
                  expected[i].cycle,
                  expected[i].word,
                  expected[i].frame
                  ));
      end
      expected.delete();
    endfunction
  endclass

  // Event expected on the AXI4-Stream port
  typedef logic [RECORD_W-1:0] word_queue_t[$];

  typedef struct {
    int number;
    bit lossy;
    int keep;
    int absent;
    word_queue_t words;
  } event_t;

  localparam int TRAILER_TRUNC_BIT = 54;
  localparam int TRAILER_LOST_BIT = 53;
  localparam int TRAILER_DROPPED_BIT = 52;
  localparam int TRAILER_COUNT_W = 16;

  // Channel masks for the 5x5 crystals around every cluster record
  function automatic word_queue_t mask_words(word_queue_t records);
    logic [CH_PER_LINK-1:0] link_mask[MASK_WORDS*MASK_LINKS_PER_WORD];
    word_queue_t words;
    logic [RECORD_W-1:0] word;
    int col;
    int row;
    int row_low;
    int row_high;
    int crystal;
    foreach (link_mask[i]) link_mask[i] = '0;
    foreach (records[i]) begin
      if (records[i][63:55] != TYPE_CLUSTER) continue;
      col = int'($signed(records[i][37:32]));
      col = (col < 0) ? col + HALF_COLS : col + HALF_COLS - 1;
      row = int'($signed(records[i][41:38])) + HALF_ROWS;
      row_low = (row < HALF_ROWS) ? 0 : HALF_ROWS;
      row_high = row_low + HALF_ROWS - 1;
      for (int c = col - 2; c <= col + 2; c++) begin
        for (int r = row - 2; r <= row + 2; r++) begin
          if (c < 0 || c >= COLS || r < row_low || r > row_high) continue;
          crystal = c * ROWS + r;
          link_mask[crystal/CH_PER_LINK][crystal%CH_PER_LINK] = 1'b1;
        end
      end
    end
    for (int w = 0; w < MASK_WORDS; w++) begin
      word = '0;
      word[63:55] = TYPE_MASK;
      word[54:48] = 7'(MASK_LINKS_PER_WORD * w);
      word[15:0] = link_mask[MASK_LINKS_PER_WORD*w];
      word[31:16] = link_mask[MASK_LINKS_PER_WORD*w+1];
      word[47:32] = link_mask[MASK_LINKS_PER_WORD*w+2];
      words.push_back(word);
    end
    return words;
  endfunction

  function automatic bit words_equal(word_queue_t first, word_queue_t second);
    if (first.size() != second.size()) return 1'b0;
    foreach (first[i]) begin
      if (first[i] !== second[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Position and polar records against float64, the bounds of the position unit
  localparam real POSITION_LIMIT_MM = 0.05;
  localparam real ANGLE_LIMIT_DEGREES = 0.005;
  localparam int NUM_POSITION_FIELDS = 4;

  typedef real position_values_t[NUM_POSITION_FIELDS];

  function automatic string position_field_name(int field);
    case (field)
      0: return "x";
      1: return "y";
      2: return "radius";
      default: return "angle";
    endcase
  endfunction

  // Record fields in mm and degrees
  function automatic position_values_t record_values(logic [RECORD_W-1:0] position,
                                                     logic [RECORD_W-1:0] polar);
    position_values_t values;
    values[0] = real'($signed(position[54:37])) / 64.0;
    values[1] = real'($signed(position[36:19])) / 64.0;
    values[2] = real'(int'(polar[54:37])) / 64.0;
    values[3] = real'($signed(polar[36:21])) / 256.0;
    return values;
  endfunction

  // Float64 values of one cluster
  class exact_position;
    real value[NUM_POSITION_FIELDS];
  endclass

  class position_checker;
    exact_position expected[string];
    string keys_of_event[int][$];
    real worst[NUM_POSITION_FIELDS];
    int checked;
    int unchecked;

    function new();
      checked   = 0;
      unchecked = 0;
      foreach (worst[field]) worst[field] = 0.0;
    endfunction

    function string key(int event_index, logic [RECORD_W-1:0] cluster);
      return $sformatf("%0d %016h", event_index, cluster);
    endfunction

    function void load();
      text_reader reader = new("expect_positions.txt");
      longint value;
      logic [63:0] hex;
      real field_value;
      exact_position entry;
      string entry_key;
      while (reader.next()) begin
        if (!reader.expect_fields(2 + NUM_POSITION_FIELDS)) continue;
        if (!reader.dec_field(0, value)) continue;
        if (!reader.hex_field(1, hex)) continue;
        entry = new();
        for (int field = 0; field < NUM_POSITION_FIELDS; field++) begin
          void'(reader.real_field(2 + field, field_value));
          entry.value[field] = field_value;
        end
        entry_key = key(int'(value), hex);
        if (expected.exists(entry_key)) begin
          reader.reject("cluster record listed twice for one event");
          continue;
        end
        expected[entry_key] = entry;
        keys_of_event[int'(value)].push_back(entry_key);
      end
      $display("positions: %0d float64 positions expected", expected.size());
    endfunction

    // Check the records that follow every cluster record of one event
    function void check_event(int event_index, event_t entry, word_queue_t words);
      position_values_t values;
      exact_position exact;
      string entry_key;
      string problem;
      real error;
      real limit;
      bit cut;
      string listed[$];
      cut = words[$][TRAILER_TRUNC_BIT] === 1'b1 || words[$][TRAILER_LOST_BIT] === 1'b1;
      for (int i = 1; i < words.size() - 1; i++) begin
        if (words[i][63:55] !== TYPE_CLUSTER) continue;
        entry_key = key(event_index, words[i]);
        if (!expected.exists(entry_key)) begin
          item_fail(
              ITEM_POSITION, $sformatf(
              "event %0d: cluster record %016h has no float64 position", entry.number, words[i]));
          continue;
        end
        if (i + 2 >= words.size() || words[i+1][63:55] !== TYPE_POSITION ||
            words[i+2][63:55] !== TYPE_POLAR) begin
          if (!cut) begin
            item_fail(ITEM_POSITION, $sformatf(
                      "event %0d: cluster record %016h is not followed by its position and polar records",
                      entry.number,
                      words[i]
                      ));
          end
          unchecked++;
          continue;
        end
        exact = expected[entry_key];
        expected.delete(entry_key);
        values  = record_values(words[i+1], words[i+2]);
        problem = "";
        for (int field = 0; field < NUM_POSITION_FIELDS; field++) begin
          error = values[field] - exact.value[field];
          if (error < 0.0) error = -error;
          limit = (field == 3) ? ANGLE_LIMIT_DEGREES : POSITION_LIMIT_MM;
          if (error > worst[field]) worst[field] = error;
          if (error > limit) begin
            problem = {
              problem,
              $sformatf(
                  " %s %.6f against %.6f",
                  position_field_name(
                      field
                  ),
                  values[field],
                  exact.value[field]
              )
            };
          end
        end
        checked++;
        if (problem.len() > 0) begin
          item_fail(ITEM_POSITION, $sformatf(
                    "event %0d: cluster record %016h beyond the float64 bound:%s",
                    entry.number,
                    words[i],
                    problem
                    ));
        end else begin
          item_pass(ITEM_POSITION);
        end
      end

      // Every listed position of a whole event must have been seen
      if (keys_of_event.exists(event_index)) listed = keys_of_event[event_index];
      foreach (listed[k]) begin
        if (!expected.exists(listed[k])) continue;
        expected.delete(listed[k]);
        unchecked++;
        if (!cut && !entry.lossy) begin
          item_fail(ITEM_POSITION, $sformatf(
                    "event %0d: listed cluster %s was not sent", entry.number, listed[k]));
        end
      end
      keys_of_event.delete(event_index);
    endfunction

    function void finish();
      $display(
          "positions: %0d records checked against float64, %0d cut off, worst x %.6f mm, y %.6f mm, radius %.6f mm, angle %.6f degrees",
          checked, unchecked, worst[0], worst[1], worst[2], worst[3]);
      if (expected.size() > 0) begin
        item_fail(ITEM_POSITION, $sformatf(
                  "%0d float64 positions belong to events never received", expected.size()));
      end
    endfunction
  endclass

  class event_checker;
    event_t expected[$];
    word_queue_t received;
    int received_events;
    int event_index;
    position_checker positions;

    function new();
      received_events = 0;
      event_index = 0;
      positions = new();
    endfunction

    function void load();
      text_reader reader = new("expect_events.txt");
      event_t entry;
      bit open = 1'b0;
      longint value;
      logic [63:0] hex;
      while (reader.next()) begin
        if (!open) begin
          // Take the records that must arrive and the one that must be lost as optional fields
          if (reader.fields.size() != 4 && !reader.expect_fields(2)) continue;
          if (!reader.dec_field(0, value)) continue;
          entry.number = int'(value);
          if (!reader.dec_field(1, value)) continue;
          entry.lossy  = value[0];
          entry.keep   = 0;
          entry.absent = -1;
          if (reader.fields.size() == 4) begin
            if (!reader.dec_field(2, value)) continue;
            entry.keep = int'(value);
            if (!reader.dec_field(3, value)) continue;
            entry.absent = int'(value);
          end
          entry.words.delete();
          open = 1'b1;
        end else if (reader.fields[0] == "END") begin
          if (!reader.expect_fields(1)) continue;
          if (entry.words.size() < 2 + MASK_WORDS) reader.reject("event shorter than its frame");
          expected.push_back(entry);
          open = 1'b0;
        end else begin
          if (!reader.expect_fields(1)) continue;
          if (!reader.hex_field(0, hex)) continue;
          entry.words.push_back(hex);
        end
      end
      if (open) reader.reject("last event has no END");
      $display("events: %0d expected", expected.size());
      positions.load();
    endfunction

    function string label(event_t entry);
      return $sformatf("event %0d (frame %0d)", entry.number, entry.words[0][31:16]);
    endfunction

    // Words must match one for one
    function bit compare_exact(event_t entry, word_queue_t words);
      for (int i = 0; i < words.size() && i < entry.words.size(); i++) begin
        if (words[i] !== entry.words[i]) begin
          item_fail(
              ITEM_EVENT, $sformatf(
              "%s: word %0d is %016h, expected %016h", label(entry), i, words[i], entry.words[i]));
          return 1'b0;
        end
      end
      if (words.size() != entry.words.size()) begin
        item_fail(ITEM_EVENT, $sformatf(
                  "%s: %0d words, expected %0d", label(entry), words.size(), entry.words.size()));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // Records may be missing when the trailer flags lost data
    function bit compare_lossy(event_t entry, word_queue_t words);
      word_queue_t expected_records;
      word_queue_t records;
      word_queue_t masks;
      word_queue_t expected_masks;
      logic [RECORD_W-1:0] trailer;
      logic [RECORD_W-1:0] expected_trailer;
      int next_record = 0;
      int missing;

      if (words.size() < 2 + MASK_WORDS) begin
        item_fail(ITEM_EVENT, $sformatf("%s: only %0d words", label(entry), words.size()));
        return 1'b0;
      end
      if (words[0] !== entry.words[0]) begin
        item_fail(ITEM_EVENT, $sformatf(
                  "%s: header %016h, expected %016h", label(entry), words[0], entry.words[0]));
        return 1'b0;
      end

      // Split both events
      for (int i = 1; i < entry.words.size() - 1 - MASK_WORDS; i++) begin
        expected_records.push_back(entry.words[i]);
      end
      for (int i = entry.words.size() - 1 - MASK_WORDS; i < entry.words.size() - 1; i++) begin
        expected_masks.push_back(entry.words[i]);
      end
      for (int i = 1; i < words.size() - 1 - MASK_WORDS; i++) records.push_back(words[i]);
      for (int i = words.size() - 1 - MASK_WORDS; i < words.size() - 1; i++) begin
        masks.push_back(words[i]);
      end
      trailer = words[$];
      expected_trailer = entry.words[$];

      // Check the records that the full-load bound keeps
      for (int i = 0; i < entry.keep; i++) begin
        if (i >= records.size() || records[i] !== expected_records[i]) begin
          item_fail(ITEM_EVENT, $sformatf(
                    "%s: record %0d of %0d that must arrive is missing", label(entry), i, entry.keep
                    ));
          return 1'b0;
        end
      end

      // Match records in order against the expected window
      foreach (records[i]) begin
        while (next_record < expected_records.size() && expected_records[next_record] !== records[i]) begin
          next_record++;
        end
        if (next_record == expected_records.size()) begin
          item_fail(
              ITEM_EVENT, $sformatf(
              "%s: record %0d (%016h) is not in the expected window", label(entry), i, records[i]));
          return 1'b0;
        end
        if (next_record == entry.absent) begin
          item_fail(ITEM_EVENT, $sformatf(
                    "%s: record %0d of the window arrived, the full-load bound has it lost",
                    label(
                        entry
                    ),
                    entry.absent
                    ));
          return 1'b0;
        end
        next_record++;
      end
      missing = expected_records.size() - records.size();

      // Check the masks, rebuilt from the records sent when some are missing
      if (missing > 0) begin
        if (!words_equal(mask_words(expected_records), expected_masks)) begin
          item_fail(ITEM_EVENT, $sformatf(
                    "%s: expected masks disagree with the testbench mask rule", label(entry)));
          return 1'b0;
        end
        expected_masks = mask_words(records);
      end
      foreach (masks[i]) begin
        if (masks[i] !== expected_masks[i]) begin
          item_fail(ITEM_EVENT, $sformatf(
                    "%s: mask word %0d is %016h, expected %016h",
                    label(
                        entry
                    ),
                    i,
                    masks[i],
                    expected_masks[i]
                    ));
          return 1'b0;
        end
      end

      // Check the trailer flags and word count
      if (missing > 0 && trailer[TRAILER_LOST_BIT] !== 1'b1) begin
        item_fail(ITEM_EVENT, $sformatf(
                  "%s: %0d records missing without DATA_LOST", label(entry), missing));
        return 1'b0;
      end
      if ((missing == 0 && trailer[TRAILER_TRUNC_BIT] !== expected_trailer[TRAILER_TRUNC_BIT]) ||
          (missing > 0 && trailer[TRAILER_TRUNC_BIT] === 1'b1 &&
           expected_trailer[TRAILER_TRUNC_BIT] !== 1'b1)) begin
        item_fail(ITEM_EVENT, $sformatf(
                  "%s: trailer TRUNC_LIMIT is %b", label(entry), trailer[TRAILER_TRUNC_BIT]));
        return 1'b0;
      end
      if (trailer[63:55] !== expected_trailer[63:55] ||
          trailer[TRAILER_DROPPED_BIT:TRAILER_COUNT_W] !==
          expected_trailer[TRAILER_DROPPED_BIT:TRAILER_COUNT_W] ||
          trailer[TRAILER_COUNT_W-1:0] !== TRAILER_COUNT_W'(words.size())) begin
        item_fail(ITEM_EVENT, $sformatf(
                  "%s: trailer %016h, expected %016h with DATA_LOST allowed and %0d words",
                  label(
                      entry
                  ),
                  trailer,
                  expected_trailer,
                  words.size()
                  ));
        return 1'b0;
      end
      if (missing > 0) begin
        $display("note: %s: %0d records lost, DATA_LOST set", label(entry), missing);
      end
      return 1'b1;
    endfunction

    // Take one transfer, and check the event at its last word
    function void sample (logic [RECORD_W-1:0] data, logic last);
      event_t entry;
      received.push_back(data);
      if (last !== 1'b1) return;
      received_events++;
      if (expected.size() == 0) begin
        item_fail(ITEM_EVENT, $sformatf(
                  "unexpected event of %0d words, header %016h", received.size(), received[0]));
      end else begin
        entry = expected.pop_front();
        if (entry.lossy ? compare_lossy(entry, received) : compare_exact(entry, received)) begin
          item_pass(ITEM_EVENT);
        end
        positions.check_event(event_index, entry, received);
        event_index++;
      end
      received.delete();
    endfunction

    // Drop a partial event that a reset cut off
    function void reset();
      if (received.size() > 0) begin
        $display("note: reset cut an event after %0d words, header %016h", received.size(),
                 received[0]);
      end
      received.delete();
    endfunction

    function void finish();
      if (received.size() > 0) begin
        item_fail(
            ITEM_EVENT, $sformatf(
            "event of %0d words without its last word, header %016h", received.size(), received[0]
            ));
      end
      foreach (expected[i]) begin
        item_fail(ITEM_EVENT, $sformatf("%s was never sent", label(expected[i])));
      end
      expected.delete();
      positions.finish();
    endfunction

    function bit done();
      return expected.size() == 0;
    endfunction
  endclass

endpackage
