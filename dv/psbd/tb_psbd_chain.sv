module tb_psbd_chain #(
    parameter int WIDTH = 64
);

  import hbl_pkg::*;

  localparam hbl_cfg_t Cfg = (WIDTH == 32) ? HBL_CFG_XGSPON_W32 : HBL_CFG_XGSPON_W64;
  localparam int W = WIDTH;
  localparam int P = cw_words(Cfg);
  localparam int PARITY_WORDS = cw_parity_words(Cfg);
  localparam int PSBD_WORDS = psbd_words(Cfg);
  localparam int CWS = 3;
  localparam int FRAME_WORDS = PSBD_WORDS + CWS * P;
  localparam int FRAMES = 400;
  localparam int LATENCY = 8;
  localparam int RING = 16;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam logic [12:0] GENERATOR = 13'b1_0101_0011_1001;

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  // the reset is asynchronous in the design and a disable condition in assertions
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [W-1:0] in_data;
  hbl_ds_side_t in_side;
  logic [W-1:0] mid_data;
  hbl_ds_side_t mid_side;
  logic [SFC_BITS-1:0] mid_sfc;
  logic [W-1:0] out_data;
  hbl_ds_side_t out_side;
  hbl_frame_info_t frame_info;
  hbl_psbd_status_t status;
  hbl_psbd_event_t events;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hbl_psbd_decoder #(
      .Cfg(Cfg)
  ) u_psbd (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_data   (in_data),
      .in_side   (in_side),
      .out_data  (mid_data),
      .out_side  (mid_side),
      .out_sfc   (mid_sfc),
      .frame_info(frame_info),
      .status    (status),
      .events    (events)
  );

  hbl_descrambler #(
      .Cfg(Cfg)
  ) u_descrambler (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (mid_data),
      .in_side (mid_side),
      .in_sfc  (mid_sfc),
      .out_data(out_data),
      .out_side(out_side)
  );

  // line format helpers

  function automatic logic [63:0] hec_encode(logic [50:0] field);
    logic [62:0] value;
    value = {field, 12'b0};
    for (int i = 62; i >= 12; i--) begin
      if (value[i]) begin
        value[i-:13] ^= GENERATOR;
      end
    end
    value[62:12] = field;
    return {value, ^value};
  endfunction

  function automatic logic [63:0] flip_bits(logic [63:0] value, int count);
    logic [63:0] mask;
    mask = '0;
    while ($countones(
        mask
    ) < count) begin
      mask[$urandom%64] = 1'b1;
    end
    return value ^ mask;
  endfunction

  function automatic int pick_flips();
    int roll;
    roll = int'($urandom % 100);
    if (roll < 45) return 0;
    if (roll < 60) return 1;
    if (roll < 75) return 2;
    return 3;
  endfunction

  // expected stream, by cycle

  logic [W-1:0] expect_data[RING];
  hbl_ds_side_t expect_side[RING];
  bit expect_check_data[RING];
  int cycle;

  // expected frame results
  typedef struct {
    int tag;
    logic [50:0] sfc;
    bit sfc_ok;
    logic [50:0] ponid;
    bit ponid_ok;
    bit jump;
    bit change;
    logic [50:0] last_sfc;
    logic [50:0] stored_ponid;
    bit known;
  } result_t;
  result_t results[$];

  int frames_checked;
  int words_checked;
  int jumps;
  int discards;
  int pon_fails;
  int losses;

  task automatic drive(logic [W-1:0] data, hbl_ds_side_t side, logic [W-1:0] plain, bit check);
    #1;
    in_data = data;
    in_side = side;
    expect_data[(cycle+1+LATENCY)%RING] = plain;
    expect_side[(cycle+1+LATENCY)%RING] = side;
    expect_check_data[(cycle+1+LATENCY)%RING] = check;
    @(posedge clk);
  endtask

  // stimulus and frame model

  // cover points of each frame whose PSBd arrives whole: HEC flips on the
  // SFC and the PON-ID, and the SFC against the prediction

  typedef enum int {
    SFC_NO_PREDICTION,
    SFC_AS_PREDICTED,
    SFC_WRAP,
    SFC_JUMP_FORWARD,
    SFC_JUMP_BACKWARD,
    SFC_DISCARDED
  } sfc_kind_e;

  int cover_sfc_flips;
  int cover_ponid_flips;
  sfc_kind_e cover_sfc_kind;

  covergroup cg_psbd_frames;
    cp_sfc_flips: coverpoint cover_sfc_flips {bins flips[] = {[0 : 3]};}
    cp_ponid_flips: coverpoint cover_ponid_flips {bins flips[] = {[0 : 3]};}
    cp_sfc_kind: coverpoint cover_sfc_kind {
      bins wrap = {SFC_WRAP};
      bins jump_forward = {SFC_JUMP_FORWARD};
      bins jump_backward = {SFC_JUMP_BACKWARD};
    }
  endgroup

  cg_psbd_frames psbd_frames = new;

  initial begin
    logic [50:0] sfc;
    logic [50:0] ponid;
    logic [50:0] prediction;
    bit prediction_valid;
    logic [50:0] last_sfc;
    logic [50:0] stored_ponid;
    bit known;
    bit restart;
    int tag;
    rst_n   = 1'b0;
    in_data = '0;
    in_side = '0;
    cycle   = 0;
    for (int i = 0; i < RING; i++) begin
      expect_side[i] = '0;
      expect_check_data[i] = 1'b0;
    end
    sfc = 51'h7FFFF_FFFF_FFF0;
    ponid = 51'h1234_5678_9ABC;
    prediction = '0;
    prediction_valid = 1'b0;
    last_sfc = '0;
    stored_ponid = '0;
    known = 1'b0;
    restart = 1'b1;
    tag = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    for (int frame = 0; frame < FRAMES; frame++) begin
      logic [63:0] sfc_struct;
      logic [63:0] pon_struct;
      logic [191:0] psbd;
      int sfc_flips;
      int pon_flips;
      int loss_at;
      logic [57:0] history;
      logic [57:0] seed;
      int n;

      // this frame's fields
      if (frame % 37 == 20) begin
        sfc = 51'({$urandom, $urandom});
      end
      if (frame % 29 == 10) begin
        ponid = 51'({$urandom, $urandom});
      end
      sfc_flips = pick_flips();
      pon_flips = pick_flips();
      loss_at = (($urandom % 100) < 8) ? int'($urandom % FRAME_WORDS) : FRAME_WORDS;
      sfc_struct = flip_bits(hec_encode(sfc), sfc_flips);
      pon_struct = flip_bits(hec_encode(ponid), pon_flips);
      psbd = {PSYNC, sfc_struct ^ PSBD_MASK, pon_struct ^ PSBD_MASK};

      // model, for a frame whose PSBd arrives whole
      if (loss_at >= PSBD_WORDS) begin
        result_t r;
        bit ok;
        ok = sfc_flips < 3;
        if (restart) begin
          prediction_valid = 1'b0;
        end
        r.tag = tag;
        r.sfc = sfc;
        r.sfc_ok = ok;
        r.ponid = ponid;
        r.ponid_ok = pon_flips < 3;
        r.jump = ok && prediction_valid && (sfc != prediction);
        cover_sfc_flips = sfc_flips;
        cover_ponid_flips = pon_flips;
        if (!ok) cover_sfc_kind = SFC_DISCARDED;
        else if (!prediction_valid) cover_sfc_kind = SFC_NO_PREDICTION;
        else if (!r.jump) cover_sfc_kind = sfc == '0 ? SFC_WRAP : SFC_AS_PREDICTED;
        else if (51'(sfc - prediction) < 51'(1) << 50) cover_sfc_kind = SFC_JUMP_FORWARD;
        else cover_sfc_kind = SFC_JUMP_BACKWARD;
        psbd_frames.sample();
        if (ok) begin
          prediction = sfc + 1'b1;
          prediction_valid = 1'b1;
          last_sfc = sfc;
        end else if (prediction_valid) begin
          prediction = prediction + 1'b1;
        end
        r.change = r.ponid_ok && (!known || ponid != stored_ponid);
        if (r.change) begin
          stored_ponid = ponid;
          known = 1'b1;
        end
        r.last_sfc = last_sfc;
        r.stored_ponid = stored_ponid;
        r.known = known;
        if (!r.ponid_ok) begin
          r.ponid = 'x;
        end
        if (!ok) begin
          r.sfc = 'x;
        end
        results.push_back(r);
        jumps += int'(r.jump);
        discards += int'(!ok);
        pon_fails += int'(!r.ponid_ok);
      end

      // words
      seed = {sfc, 7'h7F};
      history = '0;
      n = 0;
      for (int word = 0; word < loss_at; word++) begin
        hbl_ds_side_t side;
        logic [W-1:0] plain;
        logic [W-1:0] line;
        side = '0;
        side.valid = 1'b1;
        side.frame_tag = FRAME_TAG_BITS'(tag);
        if (word < PSBD_WORDS) begin
          side.sof = (word == 0);
          side.psbd = 1'b1;
          line = psbd[191-W*word-:W];
          drive(line, side, line, 1'b1);
        end else begin
          int cw;
          int position;
          cw = (word - PSBD_WORDS) / P;
          position = (word - PSBD_WORDS) % P;
          side.cw_start = (position == 0);
          side.cw_end = (position == P - 1);
          side.parity = (position >= P - PARITY_WORDS);
          side.first_cw = (cw == 0);
          side.last_cw = (cw == CWS - 1);
          side.discard = (sfc_flips >= 3);
          plain = W'({$urandom, $urandom});
          line = plain;
          for (int b = W - 1; b >= 0; b--) begin
            logic bit_value;
            bit_value = (n < 58) ? seed[57-n] : history[57] ^ history[38];
            history   = {history[56:0], bit_value};
            line[b] ^= bit_value;
            n++;
          end
          drive(line, side, plain, sfc_flips < 3);
        end
      end
      tag = (tag + 1) % 4;
      sfc = sfc + 1'b1;
      restart = 1'b0;

      // signal loss: an idle gap, then a fresh sync
      if (loss_at < FRAME_WORDS) begin
        int gap;
        gap = 1 + int'($urandom % 20);
        losses++;
        for (int i = 0; i < gap; i++) begin
          drive(W'({$urandom, $urandom}), '0, '0, 1'b0);
        end
        restart = 1'b1;
      end
    end

    for (int i = 0; i < 2 * LATENCY; i++) begin
      drive('0, '0, '0, 1'b0);
    end
    if (results.size() != 0) begin
      $fatal(1, "%0d frame results missing", results.size());
    end
    $display(
        "psbd W=%0d: %0d frames, %0d words checked, %0d jumps, %0d discards, %0d PON-ID fails, %0d losses",
        W, frames_checked, words_checked, jumps, discards, pon_fails, losses);
    $display("PASS tb_psbd_chain");
    $finish;
  end

  // output checks

  initial begin
    frames_checked = 0;
    words_checked  = 0;
    forever begin
      @(posedge clk);
      #2;
      cycle++;
      if (rst_n) begin
        logic [$clog2(RING)-1:0] slot;
        slot = $clog2(RING)'(cycle % RING);
        if (out_side.valid !== expect_side[slot].valid ||
            (expect_side[slot].valid && out_side !== expect_side[slot])) begin
          $fatal(1, "cycle %0d: side %p, expected %p", cycle, out_side, expect_side[slot]);
        end
        if (expect_check_data[slot]) begin
          if (out_data !== expect_data[slot]) begin
            $fatal(1, "cycle %0d: data %h, expected %h", cycle, out_data, expect_data[slot]);
          end
          words_checked++;
        end
        if (frame_info.valid) begin
          result_t r;
          if (results.size() == 0) begin
            $fatal(1, "unexpected frame result");
          end
          r = results.pop_front();
          if (frame_info.frame_tag != FRAME_TAG_BITS'(r.tag) || frame_info.sfc_ok != r.sfc_ok ||
              frame_info.ponid_ok != r.ponid_ok || (r.sfc_ok && frame_info.sfc != r.sfc) ||
              (r.ponid_ok && frame_info.ponid != r.ponid)) begin
            $fatal(1, "frame result %p, expected %p", frame_info, r);
          end
          if (events.sfc_hec_fail != !r.sfc_ok || events.sfc_jump != r.jump ||
              events.ponid_hec_fail != !r.ponid_ok || events.ponid_change != r.change) begin
            $fatal(1, "events %p for frame %p", events, r);
          end
          if (status.last_sfc != r.last_sfc || status.ponid != r.stored_ponid ||
              status.ponid_known != r.known) begin
            $fatal(1, "status %p for frame %p", status, r);
          end
          frames_checked++;
        end else if (events != '0) begin
          $fatal(1, "event without a frame result");
        end
      end
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
