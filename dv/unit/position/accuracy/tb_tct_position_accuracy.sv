// Position accuracy run

module tb_tct_position_accuracy;
  import tct_pkg::*;

  localparam int COMMIT_LEAD = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  frame_t in_frame = '0;
  logic in_top = 1'b0;
  logic [MAX_CLUSTERS-1:0] in_cluster_valid = '0;
  cluster_t [MAX_CLUSTERS-1:0] in_cluster = '0;
  cfg_t cfg = '0;
  logic commit_pending = 1'b0;
  frame_t commit_frame = '0;
  logic tbl_we = 1'b0;
  logic [TBL_INDEX_W-1:0] tbl_addr = '0;
  logic [APB_DATA_W-1:0] tbl_wdata = '0;
  logic [TBL_INDEX_W-1:0] tbl_raddr = '0;
  logic [APB_DATA_W-1:0] tbl_rdata;
  logic out_valid;
  frame_t out_frame;
  logic out_top;
  logic [MAX_CLUSTERS-1:0] out_cluster_valid;
  cluster_t [MAX_CLUSTERS-1:0] out_cluster;
  position_t [MAX_CLUSTERS-1:0] out_position;

  int results_file;
  int sent = 0;
  int received = 0;
  frame_t frame = '0;
  logic top = 1'b1;

  always #1 clk = ~clk;

  tct_position u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_valid         (in_valid),
      .i_frame         (in_frame),
      .i_top           (in_top),
      .i_cluster_valid (in_cluster_valid),
      .i_cluster       (in_cluster),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .i_tbl_we        (tbl_we),
      .i_tbl_addr      (tbl_addr),
      .i_tbl_wdata     (tbl_wdata),
      .i_tbl_raddr     (tbl_raddr),
      .o_tbl_rdata     (tbl_rdata),
      .o_valid         (out_valid),
      .o_frame         (out_frame),
      .o_top           (out_top),
      .o_cluster_valid (out_cluster_valid),
      .o_cluster       (out_cluster),
      .o_position      (out_position)
  );

  // Write every valid position in stream order, with the position and polar records the ring stores
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
        if (out_cluster_valid[slot]) begin
          $fdisplay(results_file, "%0d %0d %0d %0d %0d %0d %016h %016h",
                    $signed(out_position[slot].sx), $signed(out_position[slot].sy),
                    $signed(out_position[slot].x), $signed(out_position[slot].y),
                    out_position[slot].radius, $signed(out_position[slot].angle),
                    position_xy_record(out_position[slot]), position_polar_record(
                    out_position[slot]));
          received++;
        end
      end
    end
  end

  // Drive one half with up to four clusters
  task automatic send_half(int count, cluster_t clusters[MAX_CLUSTERS]);
    @(negedge clk);
    tbl_we = 1'b0;
    in_valid = 1'b1;
    in_frame = frame;
    in_top = top;
    in_cluster_valid = MAX_CLUSTERS'((1 << count) - 1);
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      in_cluster[slot] = clusters[slot];
    end
    sent += count;
    if (!top) frame++;
    top = !top;
  endtask

  task automatic idle();
    @(negedge clk);
    tbl_we = 1'b0;
    in_valid = 1'b0;
    in_cluster_valid = '0;
  endtask

  task automatic write_entry(int index, int value);
    @(negedge clk);
    in_valid = 1'b0;
    in_cluster_valid = '0;
    tbl_we = 1'b1;
    tbl_addr = TBL_INDEX_W'(index);
    tbl_wdata = APB_DATA_W'(value);
  endtask

  // Commit the written tables with empty halves until the switch has passed
  task automatic commit();
    cluster_t none[MAX_CLUSTERS];
    foreach (none[slot]) none[slot] = '0;
    if (!top) send_half(0, none);
    @(negedge clk);
    tbl_we = 1'b0;
    in_valid = 1'b0;
    commit_pending = 1'b1;
    commit_frame = frame + frame_t'(COMMIT_LEAD);
    repeat (2 * COMMIT_LEAD + 2) send_half(0, none);
    @(negedge clk);
    in_valid = 1'b0;
    commit_pending = 1'b0;
  endtask

  initial begin
    string dir;
    string line;
    string kind;
    int cases_file;
    int pending_count;
    cluster_t pending[MAX_CLUSTERS];
    int code;

    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir given");
    cases_file = $fopen({dir, "/cases.txt"}, "r");
    if (cases_file == 0) $fatal(1, "cannot open %s/cases.txt", dir);
    results_file = $fopen({dir, "/results.txt"}, "w");
    if (results_file == 0) $fatal(1, "cannot write %s/results.txt", dir);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    pending_count = 0;
    foreach (pending[slot]) pending[slot] = '0;

    while ($fgets(
        line, cases_file
    )) begin
      code = $sscanf(line, "%s", kind);
      if (code != 1 || kind == "#") continue;
      if (kind == "W") begin
        int index;
        int value;
        code = $sscanf(line, "W %d %d", index, value);
        if (code != 2) $fatal(1, "bad line: %s", line);
        if (pending_count > 0) begin
          send_half(pending_count, pending);
          pending_count = 0;
        end
        write_entry(index, value);
      end else if (kind == "COMMIT") begin
        if (pending_count > 0) begin
          send_half(pending_count, pending);
          pending_count = 0;
        end
        commit();
      end else if (kind == "C") begin
        int col;
        int row;
        int energy;
        int colsum[3];
        int rowsum[3];
        cluster_t cluster;
        code = $sscanf(
            line,
            "C %d %d %d %d %d %d %d %d %d",
            col,
            row,
            energy,
            colsum[0],
            colsum[1],
            colsum[2],
            rowsum[0],
            rowsum[1],
            rowsum[2]
        );
        if (code != 9) $fatal(1, "bad line: %s", line);
        cluster = '0;
        cluster.col = COL_W'(col);
        cluster.row = ROW_W'(row);
        cluster.energy = sum_t'(energy);
        for (int k = 0; k < 3; k++) begin
          cluster.colsum[k] = LINE_W'(colsum[k]);
          cluster.rowsum[k] = LINE_W'(rowsum[k]);
        end
        pending[pending_count++] = cluster;
        if (pending_count == MAX_CLUSTERS) begin
          send_half(pending_count, pending);
          pending_count = 0;
        end
      end else begin
        $fatal(1, "bad line: %s", line);
      end
    end
    if (pending_count > 0) send_half(pending_count, pending);
    repeat (POSITION_LATENCY + 4) idle();
    $fclose(results_file);
    $display("accuracy run: %0d clusters sent, %0d positions written", sent, received);
    if (sent != received) $fatal(1, "positions lost");
    $finish;
  end

endmodule
