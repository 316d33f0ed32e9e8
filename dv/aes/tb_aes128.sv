module tb_aes128;

  localparam int BLOCK_BITS = hbl_xgtc_pkg::AES_BLOCK_BITS;
  localparam int KEY_BITS = hbl_xgtc_pkg::AES_KEY_BITS;
  localparam int LATENCY = 11;
  localparam int VALID_BITS = 4;
  localparam int CYCLE_BITS = VALID_BITS + KEY_BITS + 2 * BLOCK_BITS;
  localparam int MAX_CYCLES = 32_768;
  localparam int RESET_CYCLES = 3;
  localparam int DRAIN_CYCLES = 4 * LATENCY;
  localparam int WATCHDOG_CYCLES = MAX_CYCLES + 1_000;

  // clock, reset, dut

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  // the reset is asynchronous in the design and a disable condition in assertions
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic in_valid;
  logic [BLOCK_BITS-1:0] in_block;
  logic [KEY_BITS-1:0] in_key;
  logic out_valid;
  logic [BLOCK_BITS-1:0] out_block;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hbl_aes128 u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_block (in_block),
      .in_key   (in_key),
      .out_valid(out_valid),
      .out_block(out_block)
  );

  // vectors

  logic [CYCLE_BITS-1:0] cycle_mem[MAX_CYCLES];
  logic [31:0] count_mem[2];
  int cycle_count;
  int reset_at;

  initial begin
    string dir;
    if (hbl_xgtc_pkg::AES_LATENCY != LATENCY) begin
      $fatal(1, "AES_LATENCY is %0d, the core must take %0d cycles", hbl_xgtc_pkg::AES_LATENCY,
             LATENCY);
    end
    if (!$value$plusargs("vectors=%s", dir)) begin
      $fatal(1, "no +vectors=DIR given");
    end
    $readmemh({dir, "/aes_count.hex"}, count_mem);
    cycle_count = int'(count_mem[0]);
    reset_at = int'(count_mem[1]);
    if (cycle_count <= LATENCY || cycle_count > MAX_CYCLES || reset_at <= LATENCY ||
        reset_at >= cycle_count) begin
      $fatal(1, "bad vector counts %0d and %0d", cycle_count, reset_at);
    end
    $readmemh({dir, "/aes_cycles.hex"}, cycle_mem, 0, cycle_count - 1);
  end

  // stimulus

  // the cipher expected of the block on the inputs, sampled with them
  logic [BLOCK_BITS-1:0] in_cipher;
  int cycles;
  int launched;
  int checked;
  int flushed;
  int resumed;
  logic reset_before;
  logic [LATENCY-1:0] valid_history;
  logic [BLOCK_BITS-1:0] cipher_history[LATENCY];

  function automatic logic [BLOCK_BITS-1:0] random_block();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  task automatic drive_cycle(int index);
    logic [CYCLE_BITS-1:0] line;
    line = cycle_mem[index];
    in_valid = line[CYCLE_BITS-1-:VALID_BITS] != '0;
    in_key = line[2*BLOCK_BITS+:KEY_BITS];
    in_block = line[BLOCK_BITS+:BLOCK_BITS];
    in_cipher = line[0+:BLOCK_BITS];
  endtask

  task automatic drive_random(logic valid);
    in_valid = valid;
    in_key = random_block();
    in_block = random_block();
    in_cipher = '0;
  endtask

  // Reset is asserted mid-cycle with the pipeline full, and in_valid is held
  // high through it, so that any block launched in reset would come out after.
  task automatic mid_reset();
    if (valid_history != '1) begin
      $fatal(1, "cycle %0d: reset with %0d of %0d stages in flight", cycles,
             $countones(valid_history), LATENCY);
    end
    drive_random(1'b1);
    #2 rst_n = 1'b0;
    #1;
    if (out_valid !== 1'b0) begin
      $fatal(1, "cycle %0d: out_valid %b after reset asserted", cycles, out_valid);
    end
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      #1 drive_random(1'($urandom % 2));
    end
    rst_n = 1'b1;
  endtask

  // the reset gets an edge of its own, so that nothing rests on initial values
  initial begin
    rst_n = 1'b1;
    drive_random(1'b0);
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int index = 0; index < cycle_count; index++) begin
      @(posedge clk);
      #1;
      if (index == reset_at) begin
        mid_reset();
      end
      drive_cycle(index);
    end

    // nothing may follow the last block
    repeat (DRAIN_CYCLES) begin
      @(posedge clk);
      #1 drive_random(1'b0);
    end
    @(posedge clk);
    #1;

    if (launched != checked + flushed || valid_history != '0) begin
      $fatal(1, "%0d blocks launched, %0d checked, %0d flushed by the reset", launched, checked,
             flushed);
    end
    if (flushed != LATENCY) begin
      $fatal(1, "the reset flushed %0d blocks, expected %0d", flushed, LATENCY);
    end
    if (resumed != 1) begin
      $fatal(1, "%0d blocks launched in the first cycle after a reset, expected 1", resumed);
    end
    $display("aes128: %0d blocks checked over %0d cycles, %0d flushed by the reset, %0d %s",
             checked, cycles, flushed, resumed, "launched in the first cycle after it");
    $display("PASS tb_aes128");
    $finish;
  end

  // check

  // out_valid in cycle c is in_valid of cycle c - LATENCY, and out_block the
  // cipher that came with it
  always @(posedge clk) begin
    cycles++;
    if (!rst_n) begin
      if (out_valid !== 1'b0) begin
        $fatal(1, "cycle %0d: out_valid %b in reset", cycles, out_valid);
      end
      flushed += $countones(valid_history);
      valid_history = '0;
      reset_before  = 1'b1;
    end else begin
      if (reset_before && in_valid === 1'b1) begin
        resumed++;
      end
      reset_before = 1'b0;
      if (out_valid !== valid_history[LATENCY-1]) begin
        $fatal(1, "cycle %0d: out_valid %b, expected %b", cycles, out_valid,
               valid_history[LATENCY-1]);
      end
      if (valid_history[LATENCY-1]) begin
        if (out_block !== cipher_history[LATENCY-1]) begin
          $fatal(1, "cycle %0d, block %0d: out_block %h, expected %h", cycles, checked, out_block,
                 cipher_history[LATENCY-1]);
        end
        checked++;
      end
      for (int stage = LATENCY - 1; stage > 0; stage--) begin
        cipher_history[stage] = cipher_history[stage-1];
      end
      cipher_history[0] = in_cipher;
      valid_history = {valid_history[LATENCY-2:0], in_valid};
      if (in_valid === 1'b1) begin
        launched++;
      end
    end
  end

  // watchdog

  initial begin
    cycles = 0;
    launched = 0;
    checked = 0;
    flushed = 0;
    resumed = 0;
    reset_before = 1'b0;
    valid_history = '0;
    forever begin
      @(posedge clk);
      if (cycles > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog after %0d blocks checked", checked);
      end
    end
  end

endmodule
