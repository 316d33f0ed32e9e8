module tb_rs_encoder #(
    parameter int WIDTH = 64
);

  import hbl_pkg::*;

  localparam hbl_cfg_t Cfg = (WIDTH == 32) ? HBL_CFG_XGSPON_W32 : HBL_CFG_XGSPON_W64;
  localparam int W = WIDTH;
  localparam int SYMBOLS = W / 8;
  localparam int HALF_SYMBOLS = 4;
  localparam int K = US_RS_K;
  localparam int NSYM = US_RS_PARITY;
  localparam int MAX_CASES = 512;
  localparam int WATCHDOG_CYCLES = 1_000_000;

  localparam int PASS_BACK_TO_BACK = 0;
  localparam int PASS_RANDOM_GAPS = 1;
  localparam int PASS_EVERY_FOURTH = 2;
  localparam int PASSES = 3;

  // clock, reset, dut

  logic              clk;
  /* verilator lint_off SYNCASYNCNET */
  // the reset is asynchronous in the design and a disable condition in assertions
  logic              rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic              in_valid;
  logic [     W-1:0] in_data;
  logic              in_first;
  logic              in_last;
  logic              in_half;
  logic              out_valid;
  logic [8*NSYM-1:0] out_parity;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hbl_rs_encoder #(
      .Cfg(Cfg)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .in_first  (in_first),
      .in_last   (in_last),
      .in_half   (in_half),
      .out_valid (out_valid),
      .out_parity(out_parity)
  );

  // vectors

  logic [      31:0] count_mem  [          1];
  logic [      31:0] length_mem [  MAX_CASES];
  logic [       7:0] data_mem   [MAX_CASES*K];
  logic [8*NSYM-1:0] parity_mem [  MAX_CASES];
  int                offset     [  MAX_CASES];
  int                case_count;
  int                byte_count;

  // independent gf(2^8) tables for the codeword check

  int                gf_exp     [        510];
  int                gf_log     [        256];

  function automatic int tb_mul(int a, int b);
    if (a == 0 || b == 0) begin
      return 0;
    end
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  // data followed by parity must have zero syndromes at alpha^0 .. alpha^15
  function automatic bit is_codeword(int first_byte, int length, logic [8*NSYM-1:0] parity);
    for (int i = 0; i < NSYM; i++) begin
      int value;
      value = 0;
      for (int n = 0; n < length; n++) begin
        value = tb_mul(value, gf_exp[i]) ^ int'(data_mem[first_byte+n]);
      end
      for (int n = 0; n < NSYM; n++) begin
        value = tb_mul(value, gf_exp[i]) ^ int'(parity[8*NSYM-1-8*n-:8]);
      end
      if (value != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // stimulus

  int drive_case;
  int pass_index;
  int half_words = 0;

  task automatic drive_idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      in_valid <= 1'b0;
      in_data  <= {W / 32{$urandom()}};
      in_first <= 1'($urandom());
      in_last  <= 1'($urandom());
      in_half  <= 1'($urandom());
    end
  endtask

  function automatic int gap_inside(int pass);
    case (pass)
      PASS_RANDOM_GAPS:  return ($urandom_range(0, 3) == 0) ? $urandom_range(1, 6) : 0;
      PASS_EVERY_FOURTH: return 3;
      PASS_BACK_TO_BACK: return 0;
      default:           return 0;
    endcase
  endfunction

  function automatic int gap_between(int pass);
    case (pass)
      PASS_RANDOM_GAPS:  return ($urandom_range(0, 1) == 0) ? $urandom_range(1, 10) : 0;
      PASS_EVERY_FOURTH: return 3;
      PASS_BACK_TO_BACK: return 0;
      default:           return 0;
    endcase
  endfunction

  task automatic drive_codeword(int case_id, int pass);
    int length;
    int words;
    length = int'(length_mem[case_id]);
    words  = (length + SYMBOLS - 1) / SYMBOLS;
    for (int w = 0; w < words; w++) begin
      logic [W-1:0] word;
      bit last;
      bit half;
      if (w != 0) begin
        drive_idle(gap_inside(pass));
      end
      last = (w == words - 1);
      half = last && (length - w * SYMBOLS == HALF_SYMBOLS) && (SYMBOLS > HALF_SYMBOLS);
      word = {W / 32{$urandom()}};
      for (int j = 0; j < SYMBOLS; j++) begin
        if (w * SYMBOLS + j < length) begin
          word[W-1-8*j-:8] = data_mem[offset[case_id]+w*SYMBOLS+j];
        end
      end
      if (half) begin
        half_words++;
      end
      @(posedge clk);
      in_valid   <= 1'b1;
      in_data    <= word;
      in_first   <= (w == 0);
      in_last    <= last;
      // in_half is ignored at W = 32, so it is left random there
      in_half    <= (SYMBOLS > HALF_SYMBOLS) ? half : 1'($urandom());
      drive_case <= case_id;
    end
  endtask

  // monitor

  typedef struct {
    int     case_id;
    longint due;
  } expect_t;

  expect_t expect_q[$];
  longint cycle = 0;
  int latency;
  int checked = 0;
  int failures = 0;

  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      if (rst_n) begin
        monitor_cycle();
      end
    end
  end

  task automatic monitor_cycle();
    if (in_valid && in_last) begin
      expect_q.push_back('{case_id: drive_case, due: cycle + longint'(latency)});
    end

    if (out_valid) begin
      expect_t item;
      if (expect_q.size() == 0) begin
        failures++;
        $error("parity with no codeword sent");
        return;
      end
      item = expect_q.pop_front();
      if (item.due != cycle) begin
        failures++;
        $error("case %0d: parity after %0d cycles instead of %0d", item.case_id,
               cycle - item.due + longint'(latency), latency);
      end
      if (out_parity !== parity_mem[item.case_id]) begin
        failures++;
        $error("case %0d, %0d bytes, pass %0d: parity %h, expected %h", item.case_id,
               length_mem[item.case_id], pass_index, out_parity, parity_mem[item.case_id]);
      end else if (!is_codeword(
              offset[item.case_id], int'(length_mem[item.case_id]), out_parity
          )) begin
        failures++;
        $error("case %0d: parity matches the vectors but leaves a nonzero syndrome", item.case_id);
      end
      checked++;
    end else if (expect_q.size() != 0 && expect_q[0].due < cycle) begin
      failures++;
      $error("case %0d: no parity at cycle %0d", expect_q[0].case_id, expect_q[0].due);
      void'(expect_q.pop_front());
    end
  endtask

  // sequence

  initial begin
    string vectors;
    int value;

    if (!$value$plusargs("vectors=%s", vectors)) begin
      $fatal(1, "missing +vectors=DIR");
    end
    $readmemh({vectors, "/count.hex"}, count_mem);
    case_count = int'(count_mem[0]);
    if (case_count <= 0 || case_count > MAX_CASES) begin
      $fatal(1, "bad case count %0d in %s", case_count, vectors);
    end
    $readmemh({vectors, "/length.hex"}, length_mem, 0, case_count - 1);
    $readmemh({vectors, "/parity.hex"}, parity_mem, 0, case_count - 1);
    byte_count = 0;
    for (int c = 0; c < case_count; c++) begin
      if (length_mem[c] < HALF_SYMBOLS || length_mem[c] > K || length_mem[c] % 4 != 0) begin
        $fatal(1, "case %0d: bad length %0d", c, length_mem[c]);
      end
      offset[c] = byte_count;
      byte_count += int'(length_mem[c]);
    end
    $readmemh({vectors, "/data.hex"}, data_mem, 0, byte_count - 1);
    $display("tb_rs_encoder: W=%0d, %0d cases, %0d bytes from %s", W, case_count, byte_count,
             vectors);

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

    latency = int'(u_dut.LATENCY);
    if (latency < 1 || latency > 2) begin
      $fatal(1, "encoder latency %0d outside 1 to 2", latency);
    end
    $display("encoder latency: %0d cycles", latency);

    rst_n = 1'b0;
    drive_idle(5);
    rst_n <= 1'b1;
    drive_idle($urandom_range(3, 20));

    // every case once per pass
    for (int pass = 0; pass < PASSES; pass++) begin
      pass_index = pass;
      for (int c = 0; c < case_count; c++) begin
        drive_codeword(c, pass);
        if (c != case_count - 1) begin
          drive_idle(gap_between(pass));
        end
      end
      drive_idle($urandom_range(1, 20));
    end

    drive_idle(latency + 5);
    finish_test();
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  task automatic finish_test();
    if (expect_q.size() != 0) begin
      failures++;
      $error("%0d codewords without parity", expect_q.size());
    end
    if (checked != PASSES * case_count) begin
      failures++;
      $error("%0d parities checked, %0d codewords sent", checked, PASSES * case_count);
    end
    $display("parities checked %0d, half last words %0d", checked, half_words);
    if (failures != 0) begin
      $fatal(1, "FAIL tb_rs_encoder: %0d failures", failures);
    end
    $display("PASS tb_rs_encoder");
    $finish;
  endtask

endmodule
