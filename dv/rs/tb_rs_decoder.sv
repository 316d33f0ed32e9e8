module tb_rs_decoder #(
    parameter int WIDTH = 64
);

  import hbl_pkg::*;

  localparam hbl_cfg_t Cfg = (WIDTH == 32) ? HBL_CFG_XGSPON_W32 : HBL_CFG_XGSPON_W64;
  localparam int W = WIDTH;
  localparam int P = cw_words(Cfg);
  localparam int DATA_WORDS = cw_data_words(Cfg);
  localparam int SYMBOLS = W / 8;
  localparam int PSBD_WORDS = psbd_words(Cfg);
  localparam int N = DS_RS_N;
  localparam int NSYM = DS_RS_PARITY;
  localparam int MAX_CASES = 2048;
  localparam int FULL_FRAMES = 2;
  localparam int EPISODES = 40;
  localparam int WATCHDOG_CYCLES = 400_000;

  localparam int KIND_EXACT = 0;
  localparam int KIND_OVER_T = 1;

  // clock, reset, dut

  logic                   clk;
  /* verilator lint_off SYNCASYNCNET */
  // the reset is asynchronous in the design and a disable condition in assertions
  logic                   rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic           [W-1:0] in_data;
  hbl_ds_side_t           in_side;
  logic           [W-1:0] out_data;
  hbl_ds_side_t           out_side;
  hbl_cw_status_t         out_status;
  hbl_cw_stat_t           cw_stat;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hbl_rs_decoder #(
      .Cfg(Cfg)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_data   (in_data),
      .in_side   (in_side),
      .out_data  (out_data),
      .out_side  (out_side),
      .out_status(out_status),
      .cw_stat   (cw_stat)
  );

  // vectors

  logic [ 7:0] rx_mem     [MAX_CASES*N];
  logic [ 7:0] exp_mem    [MAX_CASES*N];
  logic [31:0] meta_mem   [  MAX_CASES];
  logic [31:0] count_mem  [          1];
  int          case_count;

  // independent gf(2^8) tables for the output syndrome check

  int          gf_exp     [        510];
  int          gf_log     [        256];

  function automatic int tb_mul(int a, int b);
    if (a == 0 || b == 0) begin
      return 0;
    end
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  function automatic bit zero_syndrome(logic [7:0] word[N]);
    for (int i = 0; i < NSYM; i++) begin
      int value;
      value = 0;
      for (int n = 0; n < N; n++) begin
        value = tb_mul(value, gf_exp[i]) ^ int'(word[n]);
      end
      if (value != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // record of every codeword sent

  typedef struct {
    int                      case_id;
    int                      length;
    bit                      complete;
    longint                  enter_cycle;
    bit                      first_cw;
    bit                      last_cw;
    bit                      discard;
    bit [FRAME_TAG_BITS-1:0] frame_tag;
  } sent_t;

  sent_t sent_q[$];
  hbl_cw_stat_t stat_q[$];
  longint cycle;
  int next_case = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // monitor state

  sent_t current;
  bit busy;
  int index;
  longint first_out_cycle;
  longint latency;
  hbl_cw_status_t cw_status;
  logic [7:0] out_symbols[N];
  int checked_words = 0;
  int checked_codewords = 0;
  int cut_codewords = 0;
  int corrected_codewords = 0;
  int flagged_codewords = 0;
  int miscorrections = 0;
  int failures;

  // stimulus

  task automatic drive_idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      in_side <= '0;
      in_data <= W'($urandom());
    end
  endtask

  task automatic drive_psbd();
    for (int i = 0; i < PSBD_WORDS; i++) begin
      hbl_ds_side_t side;
      @(posedge clk);
      side = '0;
      side.valid = 1'b1;
      side.psbd = 1'b1;
      side.sof = (i == 0);
      in_side <= side;
      in_data <= {W / 32{$urandom()}};
    end
  endtask

  // length below P cuts the codeword short
  task automatic drive_codeword(int length, bit first_cw, bit last_cw, bit discard,
                                bit [FRAME_TAG_BITS-1:0] frame_tag);
    sent_t sent;
    sent.case_id = next_case;
    sent.length = length;
    sent.complete = (length == P);
    sent.first_cw = first_cw;
    sent.last_cw = last_cw;
    sent.discard = discard;
    sent.frame_tag = frame_tag;
    next_case = (next_case + 1) % case_count;

    for (int w = 0; w < length; w++) begin
      hbl_ds_side_t side;
      logic [W-1:0] word;
      @(posedge clk);
      if (w == 0) begin
        sent.enter_cycle = cycle + 1;
        sent_q.push_back(sent);
      end
      for (int j = 0; j < SYMBOLS; j++) begin
        word[W-1-8*j-:8] = rx_mem[sent.case_id*N+w*SYMBOLS+j];
      end
      side = '0;
      side.valid = 1'b1;
      side.cw_start = (w == 0);
      side.cw_end = (w == P - 1);
      side.parity = (w >= DATA_WORDS);
      side.first_cw = first_cw;
      side.last_cw = last_cw;
      side.discard = discard;
      side.frame_tag = frame_tag;
      in_side <= side;
      in_data <= word;
    end
  endtask

  // a frame of codewords; cut_at below count cuts that codeword at cut_length
  task automatic drive_frame(int count, int cut_at, int cut_length, bit with_psbd);
    bit discard;
    bit [FRAME_TAG_BITS-1:0] frame_tag;
    discard   = 1'($urandom_range(0, 3) == 0);
    frame_tag = FRAME_TAG_BITS'($urandom());
    if (with_psbd) begin
      drive_psbd();
    end
    for (int c = 0; c < count; c++) begin
      drive_codeword((c == cut_at) ? cut_length : P, c == 0, c == CW_PER_FRAME - 1, discard,
                     frame_tag);
      if (c == cut_at) begin
        break;
      end
    end
  endtask

  int episodes_direct = 0;
  int episodes_idle = 0;

  initial begin
    string vectors;
    int value;
    bit direct;

    if (!$value$plusargs("vectors=%s", vectors)) begin
      $fatal(1, "missing +vectors=DIR");
    end
    $readmemh({vectors, "/count.hex"}, count_mem);
    case_count = int'(count_mem[0]);
    if (case_count <= 0 || case_count > MAX_CASES) begin
      $fatal(1, "bad case count %0d in %s", case_count, vectors);
    end
    $readmemh({vectors, "/rx.hex"}, rx_mem, 0, case_count * N - 1);
    $readmemh({vectors, "/exp.hex"}, exp_mem, 0, case_count * N - 1);
    $readmemh({vectors, "/meta.hex"}, meta_mem, 0, case_count - 1);
    $display("tb_rs_decoder: W=%0d, %0d vector cases from %s", W, case_count, vectors);

    value = 1;
    for (int i = 0; i < 255; i++) begin
      gf_exp[i] = value;
      gf_exp[i+255] = value;
      gf_log[value] = i;
      value = value << 1;
      if (value >= 256) begin
        value = value ^ 'h11d;
      end
    end

    rst_n   = 1'b0;
    in_side = '0;
    in_data = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    drive_idle($urandom_range(3, 20));

    // full frames, psbd between them
    for (int f = 0; f < FULL_FRAMES; f++) begin
      drive_frame(CW_PER_FRAME, CW_PER_FRAME, 0, 1'b1);
    end
    drive_idle($urandom_range(1, 50));

    // loss of signal inside a codeword, recovery after idle or at once
    direct = 1'b0;
    for (int e = 0; e < EPISODES; e++) begin
      int count;
      count = $urandom_range(1, 6);
      drive_frame(count + 1, count, $urandom_range(1, P - 1), !direct);
      direct = 1'($urandom_range(0, 1));
      if (direct) begin
        episodes_direct++;
      end else begin
        episodes_idle++;
        drive_idle($urandom_range(1, 3 * P));
      end
    end
    drive_frame($urandom_range(3, 20), CW_PER_FRAME, 0, 1'b1);
    drive_idle(1);

    while (sent_q.size() != 0 || busy) begin
      @(posedge clk);
    end
    repeat (2 * P) @(posedge clk);
    finish_test();
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // monitor

  function automatic void fail(string message);
    failures++;
    $error("codeword case %0d: %s", current.case_id, message);
  endfunction

  initial begin
    busy = 1'b0;
    latency = -1;
    failures = 0;
    forever begin
      @(posedge clk);
      monitor_cycle();
    end
  end

  task automatic monitor_cycle();
    if (rst_n) begin
      if (cw_stat.valid) begin
        stat_q.push_back(cw_stat);
      end
      if (out_side.sof || out_side.psbd) begin
        $error("sof or psbd set at the output");
        failures++;
      end

      if (out_side.valid) begin
        if (!busy) begin
          if (sent_q.size() == 0) begin
            $error("output word with no codeword sent");
            failures++;
          end else begin
            current = sent_q.pop_front();
            busy = 1'b1;
            index = 0;
            first_out_cycle = cycle;
            cw_status = out_status;
            if (latency < 0) begin
              latency = cycle - current.enter_cycle;
              $display("latency W=%0d: %0d cycles", W, latency);
              if (latency > 3 * P) fail($sformatf("latency %0d above three codeword periods (%0d)", latency, 3 * P));
            end else if (cycle - current.enter_cycle != latency) begin
              fail($sformatf("latency %0d instead of %0d", cycle - current.enter_cycle, latency));
            end
          end
        end
        if (busy) begin
          check_word();
        end
      end else if (busy) begin
        fail($sformatf("output gap at word %0d of %0d", index, current.length));
        busy = 1'b0;
      end
    end
  endtask

  task automatic check_word();
    if (cycle != first_out_cycle + longint'(index)) begin
      fail("word out of step");
    end
    if (out_side.cw_start != (index == 0)) begin
      fail($sformatf("cw_start wrong at word %0d", index));
    end
    if (out_side.cw_end != (current.complete && index == P - 1)) begin
      fail($sformatf("cw_end wrong at word %0d", index));
    end
    if (out_side.parity != (index >= DATA_WORDS)) begin
      fail($sformatf("parity wrong at word %0d", index));
    end
    if (out_side.first_cw != current.first_cw || out_side.last_cw != current.last_cw
        || out_side.discard != current.discard || out_side.frame_tag != current.frame_tag) begin
      fail($sformatf("frame sideband wrong at word %0d", index));
    end
    if (out_status != cw_status) begin
      fail($sformatf("status changed inside the codeword at word %0d", index));
    end
    for (int j = 0; j < SYMBOLS; j++) begin
      out_symbols[index*SYMBOLS+j] = out_data[W-1-8*j-:8];
    end
    checked_words++;
    index++;
    if (index == current.length) begin
      busy = 1'b0;
      check_codeword();
    end
  endtask

  // cover points: symbol errors of each complete codeword checked

  int cover_errors;

  covergroup cg_rs_errors;
    cp_errors: coverpoint cover_errors {
      bins errors_0 = {0};
      bins errors_1_15 = {[1 : 15]};
      bins errors_16 = {16};
      bins errors_17_up = {[17 : $]};
    }
  endgroup

  cg_rs_errors rs_errors = new;

  task automatic check_codeword();
    int base;
    int kind;
    int expected_symbols;
    int expected_bits;
    bit expected_uncorrectable;
    bit unaltered;
    bit as_expected;
    int differing;
    int differing_bits;
    hbl_cw_stat_t stat;

    base = current.case_id * N;
    kind = int'(meta_mem[current.case_id][31:24]);
    expected_uncorrectable = meta_mem[current.case_id][16];
    expected_symbols = int'(meta_mem[current.case_id][15:8]);
    expected_bits = int'(meta_mem[current.case_id][7:0]);
    checked_codewords++;

    unaltered = 1'b1;
    as_expected = 1'b1;
    differing = 0;
    differing_bits = 0;
    for (int n = 0; n < current.length * SYMBOLS; n++) begin
      if (out_symbols[n] != rx_mem[base+n]) begin
        unaltered = 1'b0;
        differing++;
        differing_bits += $countones(out_symbols[n] ^ rx_mem[base+n]);
      end
      if (out_symbols[n] != exp_mem[base+n]) begin
        as_expected = 1'b0;
      end
    end

    // cut short: unaltered, flagged, no statistics
    if (!current.complete) begin
      cut_codewords++;
      if (!unaltered) fail("cut codeword altered");
      if (!cw_status.uncorrectable || cw_status.corrected != 0) fail("cut codeword not flagged");
      if (stat_q.size() != 0) fail("statistics for a cut codeword");
      stat_q.delete();
      return;
    end

    if (stat_q.size() != 1) begin
      fail($sformatf("%0d statistics pulses for one codeword", stat_q.size()));
      stat_q.delete();
      return;
    end
    stat = stat_q.pop_front();
    if (!stat.valid) fail("statistics queued without valid");
    if (stat.uncorrectable != cw_status.uncorrectable || stat.symbols != cw_status.corrected) begin
      fail("statistics differ from the word status");
    end
    if (int'(stat.bits) != differing_bits) begin
      fail($sformatf("%0d bits reported, %0d changed", stat.bits, differing_bits));
    end

    // independent checks on every complete codeword
    if (cw_status.uncorrectable) begin
      flagged_codewords++;
      if (!unaltered) fail("uncorrectable codeword altered");
      if (cw_status.corrected != 0) fail("uncorrectable codeword with corrections");
    end else begin
      if (!zero_syndrome(out_symbols)) fail("corrected codeword has a nonzero syndrome");
      if (int'(cw_status.corrected) != differing) begin
        fail($sformatf("%0d symbols reported, %0d changed", cw_status.corrected, differing));
      end
      if (differing != 0) begin
        corrected_codewords++;
      end
    end

    // against the expected vectors
    if (kind == KIND_EXACT) begin
      if (!as_expected) fail("output differs from the expected codeword");
      if (cw_status.uncorrectable != expected_uncorrectable) fail("uncorrectable flag wrong");
      if (int'(cw_status.corrected) != expected_symbols) fail("corrected symbol count wrong");
      if (int'(stat.bits) != expected_bits) fail("corrected bit count wrong");
    end else if (kind != KIND_OVER_T) begin
      fail($sformatf("unknown case kind %0d", kind));
    end else if (!cw_status.uncorrectable) begin
      miscorrections++;
      $display("case %0d: over 16 errors decoded to another codeword (%0d symbols), accepted",
               current.case_id, cw_status.corrected);
    end

    // the vectors give the count of a correctable codeword only
    cover_errors = kind == KIND_EXACT && !expected_uncorrectable ? expected_symbols : 17;
    rs_errors.sample();
  endtask

  task automatic finish_test();
    if (stat_q.size() != 0) begin
      $error("%0d statistics pulses left over", stat_q.size());
      failures++;
    end
    $display("codewords %0d (cut %0d, corrected %0d, flagged %0d, miscorrected %0d), words %0d",
             checked_codewords, cut_codewords, corrected_codewords, flagged_codewords,
             miscorrections, checked_words);
    $display("loss episodes: %0d with idle recovery, %0d with an immediate restart", episodes_idle,
             episodes_direct);
    if (failures != 0 || checked_codewords == 0 || latency < 0) begin
      $fatal(1, "FAIL tb_rs_decoder: %0d failures", failures);
    end
    $display("PASS tb_rs_decoder");
    $finish;
  endtask

endmodule
