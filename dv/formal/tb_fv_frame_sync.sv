module tb_fv_frame_sync #(
    parameter int unsigned BUILD = hbl_pkg::HBL_BUILD_XGSPON_W64,
    parameter bit SINGLE_PSYNC = 1'b0,
    parameter int unsigned FRAMES = 60
);

  import hbl_pkg::*;

  localparam hbl_cfg_t Cfg = build_cfg(BUILD);
  localparam int unsigned W = Cfg.width;
  localparam int unsigned OFFSET_BITS = offset_bits(Cfg);
  localparam int unsigned PICKS = SYNC_CANDIDATES;
  localparam int unsigned FRAME_WORDS = words_per_frame(Cfg);
  localparam int unsigned POSITION_BITS = $clog2(FRAME_WORDS);

  // clock, reset, wrapper

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  hbl_sync_ctrl_t ctrl;
  logic [W-1:0] match;
  logic [PICKS-1:0] pick_valid;
  logic [PICKS-1:0][OFFSET_BITS-1:0] pick_offset;
  logic next_sd;
  logic next_flat;
  logic [W-1:0] word;
  logic [OFFSET_BITS-1:0] slip_offset;
  logic [OFFSET_BITS-1:0] psync_offset;
  logic [POSITION_BITS-1:0] psync_phase;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fv_frame_sync #(
      .BUILD       (BUILD),
      .SINGLE_PSYNC(SINGLE_PSYNC)
  ) u_fv (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctrl        (ctrl),
      .match       (match),
      .pick_valid  (pick_valid),
      .pick_offset (pick_offset),
      .next_sd     (next_sd),
      .next_flat   (next_flat),
      .word        (word),
      .slip_offset (slip_offset),
      .watch_offset(psync_offset),
      .watch_phase (psync_phase)
  );

  // line plan, drawn once a frame

  int unsigned phase;
  int unsigned slips;
  bit psync_present;
  int unsigned los_start;
  int unsigned los_words;
  int unsigned flat_start;
  int unsigned flat_words;
  bit mode_pending;

  int unsigned gains;
  int unsigned frames_lost;
  int unsigned signals_lost;
  int unsigned misses;
  int unsigned wrap_loads;

  int unsigned frames;

  function automatic bit covered();
    return gains != 0 && frames_lost != 0 && (SINGLE_PSYNC || signals_lost != 0);
  endfunction

  function automatic bit chance(int unsigned one_in);
    return $urandom_range(one_in - 1, 0) == 0;
  endfunction

  task automatic plan_frame();
    psync_present = !chance(3);
    los_words = (!SINGLE_PSYNC && chance(10)) ? $urandom_range(24, 1) : 0;
    los_start = $urandom_range(FRAME_WORDS - 1, 0);
    flat_words = (!SINGLE_PSYNC && chance(8)) ? $urandom_range(40, 1) : 0;
    flat_start = $urandom_range(FRAME_WORDS - 1, 0);
    ctrl.confirm_count = 3'($urandom_range(3, 0));
    ctrl.loss_count = 4'($urandom_range(3, 0));
    ctrl.psync_dist = 3'($urandom_range(4, 0));
    case ($urandom_range(
        3, 0
    ))
      0: ctrl.los_run = '0;
      1: ctrl.los_run = 16'd4;
      2: ctrl.los_run = 16'd16;
      default: ctrl.los_run = 16'd1000;
    endcase
    // A mode change waits for a silent hunt, as in the proofs, so that no
    // candidate is started under the old mode. With a single PSync the
    // proofs take compatibility mode only with the PSync at offset 0.
    if (chance(8) && (!SINGLE_PSYNC || psync_offset == '0)) begin
      ctrl.compat = !ctrl.compat;
    end
  endtask

  // one word of aligner outputs

  task automatic drive_word();
    logic [W-1:0] found;
    int unsigned picked;
    logic [OFFSET_BITS-1:0] seen_offset;
    int unsigned seen_phase;

    // The slips of a load are taken as done in the next word, with slips
    // counting them modulo W. A deserializer that meets the latency contract
    // then shows the PSync at psync_offset - slips, one word early while
    // slips is above psync_offset.
    slip_offset = OFFSET_BITS'(slips);
    if (u_fv.slip_load) begin
      slips = (slips + 32'(u_fv.slip_count)) % W;
    end
    seen_offset = OFFSET_BITS'((W + 32'(psync_offset) - slips) % W);
    seen_phase  = 32'(psync_phase);
    if (slips > 32'(psync_offset)) begin
      seen_phase = (seen_phase + FRAME_WORDS - 1) % FRAME_WORDS;
    end

    found = '0;
    if (phase == seen_phase && psync_present) begin
      found[seen_offset] = 1'b1;
    end
    if (!SINGLE_PSYNC && chance(FRAME_WORDS)) begin
      found[$urandom_range(W-1, 0)] = 1'b1;
    end

    mode_pending = ctrl.compat != u_fv.compat;
    if (mode_pending) begin
      found = '0;
    end

    match = found;
    pick_valid = '0;
    pick_offset = '0;
    picked = 0;
    for (int o = 0; o < W; o++) begin
      if (found[o] && picked < PICKS) begin
        pick_valid[picked]  = 1'b1;
        pick_offset[picked] = OFFSET_BITS'(o);
        picked++;
      end
    end

    next_sd = !(los_words != 0 && phase >= los_start && phase < los_start + los_words);
    next_flat = flat_words != 0 && phase >= flat_start && phase < flat_start + flat_words;
    word = {(W / 32) {$urandom()}};
  endtask

  // stimulus

  initial begin
    rst_n = 1'b0;
    ctrl = '0;
    ctrl.compat = 1'b0;
    psync_offset = chance(4) ? '0 : OFFSET_BITS'($urandom_range(W - 1, 0));
    psync_phase = POSITION_BITS'($urandom_range(FRAME_WORDS - 1, 0));
    phase = 0;
    slips = 0;
    plan_frame();
    ctrl.compat = 1'b0;
    drive_word();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // a run that has not yet lost sync both ways goes on, up to four times as long
    frames = 0;
    while (frames < FRAMES || (!covered() && frames < 4 * FRAMES)) begin
      for (phase = 0; phase < FRAME_WORDS; phase++) begin
        @(negedge clk);
        if (phase == 0) begin
          plan_frame();
        end
        drive_word();
      end
      frames++;
    end

    @(negedge clk);
    $display(
        "tb_fv_frame_sync W=%0d: %0d frames, %0d gains, %0d frames lost, %0d signals lost, %0d misses, %0d loads past W - 1 slips",
        W, FRAMES, gains, frames_lost, signals_lost, misses, wrap_loads);
    if (!covered()) begin
      $fatal(1, "the run did not reach every state change");
    end
    $display("PASS tb_fv_frame_sync");
    $finish;
  end

  // counts

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gains <= 0;
      frames_lost <= 0;
      signals_lost <= 0;
      misses <= 0;
      wrap_loads <= 0;
    end else begin
      gains <= gains + 32'(u_fv.events.sync_gained);
      frames_lost <= frames_lost + 32'(u_fv.events.frame_lost);
      signals_lost <= signals_lost + 32'(u_fv.events.signal_lost);
      misses <= misses + 32'(u_fv.events.psync_missed);
      wrap_loads <= wrap_loads + 32'(u_fv.slip_load && u_fv.load_wrap);
    end
  end

endmodule
