module hbl_aligner #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    localparam int unsigned W = Cfg.width,
    localparam int unsigned OFFSET_BITS = hbl_pkg::offset_bits(Cfg),
    localparam int unsigned PICKS = hbl_pkg::SYNC_CANDIDATES
) (
    input  logic                                                       clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // only the mode and the distance are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hbl_pkg::hbl_sync_ctrl_t                                    ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    [          W-1:0]                  rx_data,
    input  logic                                                       rx_sd,
    output logic                                                       rx_slip,
    // to the frame synchronizer
    output logic                                                       compat,
    output logic                    [          W-1:0]                  match,
    output logic                    [      PICKS-1:0]                  pick_valid,
    output logic                    [      PICKS-1:0][OFFSET_BITS-1:0] pick_offset,
    output logic                                                       next_sd,
    output logic                                                       next_flat,
    output logic                    [          W-1:0]                  word,
    output logic                    [OFFSET_BITS-1:0]                  slip_offset,
    // from the frame synchronizer
    input  logic                                                       hunting,
    input  logic                    [OFFSET_BITS-1:0]                  sel_offset,
    input  logic                                                       slip_load,
    input  logic                    [OFFSET_BITS-1:0]                  slip_count
);

  import hbl_pkg::*;

  // a PSync starting at offset W-1 reaches into a third word at W = 32
  localparam int unsigned PSYNC_BITS = 64;
  localparam int unsigned WINDOW_WORDS = (W + PSYNC_BITS - 1 + W - 1) / W;
  localparam int unsigned WINDOW_BITS = WINDOW_WORDS * W;

  // popcounts are summed in 16-bit chunks saturated just above the largest distance
  localparam int unsigned CHUNK_BITS = 16;
  localparam int unsigned CHUNKS = PSYNC_BITS / CHUNK_BITS;
  localparam int unsigned MAX_DIST = Cfg.max_psync_dist;
  localparam int unsigned SATURATE = MAX_DIST + 1;
  localparam int unsigned COUNT_BITS = $clog2(SATURATE + 1);
  localparam int unsigned SUM_BITS = $clog2(CHUNKS * SATURATE + 1);
  localparam int unsigned DIST_BITS = 3;

  // line history taps: match at WINDOW_WORDS-1, picks done PICKS+2 stages later,
  // and the shifter reads the pair one stage after the pick output
  localparam int unsigned PICK_TAP = WINDOW_WORDS + PICKS + 1;
  localparam int unsigned SHIFT_TAP = PICK_TAP + 1;
  localparam int unsigned DEPTH = SHIFT_TAP + 1;

  // The loss flags run one word past the last word a PSync reaches, because
  // the synchronizer registers them before its decision word gets there.
  localparam int unsigned LOSS_TAP = PICK_TAP - WINDOW_WORDS;

  localparam int unsigned SLIP_GAP = 32;
  localparam int unsigned GAP_BITS = $clog2(SLIP_GAP);

  function automatic logic [4:0] count16(input logic [CHUNK_BITS-1:0] bits);
    logic [3:0][2:0] quad;
    for (int q = 0; q < 4; q++) begin
      quad[q] = 3'(bits[4*q]) + 3'(bits[4*q+1]) + 3'(bits[4*q+2]) + 3'(bits[4*q+3]);
    end
    return (5'(quad[0]) + 5'(quad[1])) + (5'(quad[2]) + 5'(quad[3]));
  endfunction

  // signal detect

  logic sd_sync;

  hbl_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_sd_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_sd),
      .q    (sd_sync)
  );

  // input words, delayed to meet the synchronized signal detect

  logic [W-1:0] rx_word;
  logic rx_filled;
  logic [DEPTH-1:0][W-1:0] line_data;
  logic [DEPTH-1:0] line_filled;
  logic [LOSS_TAP:0] line_flat;

  // sd_sync qualifies line_data[0], so line_sd[k] qualifies line_data[k+1]
  logic [LOSS_TAP-1:0] line_sd;

  always_ff @(posedge clk) begin
    rx_word   <= rx_data;
    line_data <= {line_data[DEPTH-2:0], rx_word};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_filled <= 1'b0;
      line_filled <= '0;
      line_sd <= '1;
      line_flat <= '0;
    end else begin
      rx_filled <= 1'b1;
      line_filled <= {line_filled[DEPTH-2:0], rx_filled};
      line_sd <= {line_sd[LOSS_TAP-2:0], sd_sync};
      line_flat <= {
        line_flat[LOSS_TAP-1:0], rx_filled && line_filled[0] && (rx_word == {W{line_data[0][0]}})
      };
    end
  end

  // settings, frozen while a candidate or sync is held

  logic [DIST_BITS-1:0] match_dist;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compat <= 1'b0;
      match_dist <= '0;
    end else if (hunting) begin
      compat <= ctrl.compat;
      match_dist <= (ctrl.psync_dist > DIST_BITS'(MAX_DIST)) ? DIST_BITS'(MAX_DIST) : ctrl.psync_dist;
    end
  end

  // chunk distances at every offset

  logic [WINDOW_BITS-1:0] window;
  logic [CHUNKS-1:0][COUNT_BITS-1:0] chunk_dist[W];
  logic chunk_filled;

  always_comb begin
    window = '0;
    for (int k = 0; k < WINDOW_WORDS; k++) begin
      window[WINDOW_BITS-1-k*W-:W] = line_data[WINDOW_WORDS-1-k];
    end
  end

  always_ff @(posedge clk) begin
    for (int o = 0; o < W; o++) begin
      logic [PSYNC_BITS-1:0] diff;
      logic [CHUNKS-1:0][COUNT_BITS-1:0] counts;
      diff = window[WINDOW_BITS-1-o-:PSYNC_BITS] ^ PSYNC;
      for (int c = 0; c < CHUNKS; c++) begin
        logic [4:0] count;
        count = count16(diff[PSYNC_BITS-1-c*CHUNK_BITS-:CHUNK_BITS]);
        counts[c] = (count > 5'(SATURATE)) ? COUNT_BITS'(SATURATE) : COUNT_BITS'(count);
      end
      chunk_dist[o] <= counts;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_filled <= 1'b0;
    end else begin
      chunk_filled <= line_filled[WINDOW_WORDS-1];
    end
  end

  // match vector

  logic [W-1:0] match_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_found <= '0;
    end else begin
      for (int o = 0; o < W; o++) begin
        logic [SUM_BITS-1:0] total;
        total = '0;
        for (int c = 0; c < CHUNKS; c++) begin
          total = total + SUM_BITS'(chunk_dist[o][c]);
        end
        match_found[o] <= chunk_filled && (total <= SUM_BITS'(match_dist));
      end
    end
  end

  // picks in stream order, one per stage

  logic [W-1:0] stage_match[PICKS+1];
  logic [W-1:0] stage_rest[PICKS];
  logic [PICKS-1:0] stage_valid[PICKS+1];
  logic [PICKS-1:0][OFFSET_BITS-1:0] stage_offset[PICKS+1];

  assign stage_match[0]  = match_found;
  assign stage_rest[0]   = match_found;
  assign stage_valid[0]  = '0;
  assign stage_offset[0] = '0;

  for (genvar p = 0; p < PICKS; p++) begin : g_pick
    logic [W-1:0] lowest;
    logic [OFFSET_BITS-1:0] lowest_offset;

    always_comb begin
      lowest = stage_rest[p] & (~stage_rest[p] + W'(1));
      lowest_offset = '0;
      for (int o = 0; o < W; o++) begin
        if (lowest[o]) begin
          lowest_offset = lowest_offset | OFFSET_BITS'(o);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_match[p+1]  <= '0;
        stage_valid[p+1]  <= '0;
        stage_offset[p+1] <= '0;
      end else begin
        stage_match[p+1] <= stage_match[p];
        stage_valid[p+1] <= stage_valid[p];
        stage_valid[p+1][p] <= |stage_rest[p];
        stage_offset[p+1] <= stage_offset[p];
        stage_offset[p+1][p] <= lowest_offset;
      end
    end

    if (p < PICKS - 1) begin : g_rest
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_rest[p+1] <= '0;
        end else begin
          stage_rest[p+1] <= stage_rest[p] & ~lowest;
        end
      end
    end
  end

  assign match = stage_match[PICKS];
  assign pick_valid = stage_valid[PICKS];
  assign pick_offset = stage_offset[PICKS];

  assign next_sd = line_sd[LOSS_TAP-1];
  assign next_flat = line_flat[LOSS_TAP];

  // output shifter

  logic [2*W-1:0] pair;

  assign pair = {line_data[SHIFT_TAP], line_data[PICK_TAP]};

  always_ff @(posedge clk) begin
    word <= pair[2*W-1-32'(sel_offset)-:W];
  end

  // bit slips

  logic [OFFSET_BITS-1:0] slips_pending;
  logic [GAP_BITS-1:0] slip_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slips_pending <= '0;
      slip_gap <= '0;
      slip_offset <= '0;
      rx_slip <= 1'b0;
    end else begin
      rx_slip <= 1'b0;
      if (slip_gap != '0) begin
        slip_gap <= slip_gap - 1'b1;
      end
      if (slip_load) begin
        slips_pending <= slip_count;
      end else if (hunting) begin
        slips_pending <= '0;
      end else if (slips_pending != '0 && slip_gap == '0) begin
        slips_pending <= slips_pending - 1'b1;
        slip_gap <= GAP_BITS'(SLIP_GAP - 1);
        slip_offset <= slip_offset + 1'b1;
        rx_slip <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (W == 32 || W == 64)
    else $fatal(1, "the aligner supports W = 32 or 64");
    assert (MAX_DIST <= 4)
    else $fatal(1, "PSync distance above 4 is not supported");
  end

  a_slip_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rx_slip |=> !rx_slip [* (SLIP_GAP - 1)]);

  // the synchronizer reads the slip count at a load as the start of the new slips
  a_slip_load_settled :
  assert property (@(posedge clk) disable iff (!rst_n) slip_load |-> slips_pending == '0 && !rx_slip);

  a_slip_compat :
  assert property (@(posedge clk) disable iff (!rst_n) rx_slip |-> compat);

  for (genvar p = 0; p < PICKS; p++) begin : g_pick_check
    a_pick_in_match :
    assert property (@(posedge clk) disable iff (!rst_n) pick_valid[p] |-> match[pick_offset[p]]);

    if (p > 0) begin : g_order
      a_pick_ordered :
      assert property (@(posedge clk) disable iff (!rst_n)
          pick_valid[p] |-> pick_valid[p-1] && pick_offset[p] > pick_offset[p-1]);
    end
  end

  a_no_match_unfilled :
  assert property (@(posedge clk) disable iff (!rst_n) !line_filled[PICK_TAP] |-> match == '0);
`endif

endmodule
