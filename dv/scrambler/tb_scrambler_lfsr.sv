module tb_scrambler_lfsr #(
    parameter int WIDTH = 64
);

  localparam int STATE_BITS = hbl_pkg::SCRAMBLER_BITS;
  localparam int MAX_SEEDS = 16;
  localparam int MAX_WORDS = 2 * 640;
  localparam int EPISODES = 60;
  localparam int WATCHDOG_CYCLES = 500_000;
  localparam int ADVANCE_PERCENT = 80;

  // clock, reset, dut

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  // the reset is asynchronous in the design and a disable condition in assertions
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic load;
  logic [STATE_BITS-1:0] seed;
  logic advance;
  logic [WIDTH-1:0] keystream;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hbl_scrambler_lfsr #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (load),
      .seed     (seed),
      .advance  (advance),
      .keystream(keystream)
  );

  // vectors

  logic [STATE_BITS-1:0] seed_mem[MAX_SEEDS];
  logic [WIDTH-1:0] word_mem[MAX_SEEDS*MAX_WORDS];
  logic [31:0] count_mem[2];
  int seed_count;
  int words_per_seed;

  initial begin
    string dir;
    if (!$value$plusargs("vectors=%s", dir)) begin
      $fatal(1, "no +vectors=DIR given");
    end
    $readmemh({dir, "/ks_count.hex"}, count_mem);
    seed_count = int'(count_mem[0]);
    words_per_seed = int'(count_mem[1]) * 64 / WIDTH;
    if (seed_count < 2 || seed_count > MAX_SEEDS || words_per_seed > MAX_WORDS) begin
      $fatal(1, "bad vector counts %0d and %0d", seed_count, words_per_seed);
    end
    $readmemh({dir, "/ks_seeds.hex"}, seed_mem, 0, seed_count - 1);
    $readmemh($sformatf("%s/ks_w%0d.hex", dir, WIDTH), word_mem, 0,
              seed_count * words_per_seed - 1);
  end

  // stimulus and check

  int cycles;
  int checked;
  int reloads;

  initial begin
    int current;
    int position;
    int next;
    int stop;
    bit seeded;
    rst_n = 1'b0;
    load = 1'b0;
    advance = 1'b0;
    seed = '0;
    checked = 0;
    reloads = 0;
    seeded = 1'b0;
    current = 0;
    position = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // every seed in turn, then random ones, each cut off at a random point
    for (int episode = 0; episode < EPISODES; episode++) begin
      next = (episode < seed_count) ? episode : int'($urandom % seed_count);
      stop = (episode % 4 == 3) ? words_per_seed : 1 + int'($urandom % words_per_seed);
      @(posedge clk);
      #1;
      if (seeded) begin
        if (keystream !== word_mem[current*words_per_seed+position]) begin
          $fatal(1, "seed %0d word %0d before reload: %h, expected %h", current, position,
                 keystream, word_mem[current*words_per_seed+position]);
        end
        checked++;
      end

      // a reload wins over an advance in the same cycle
      load = 1'b1;
      seed = seed_mem[next];
      advance = 1'($urandom % 2);
      @(posedge clk);
      #1;
      load = 1'b0;
      seed = STATE_BITS'({$urandom, $urandom});
      current = next;
      position = 0;
      seeded = 1'b1;
      reloads++;

      forever begin
        if (keystream !== word_mem[current*words_per_seed+position]) begin
          $fatal(1, "seed %0d word %0d: %h, expected %h", current, position, keystream,
                 word_mem[current*words_per_seed+position]);
        end
        checked++;
        if (position + 1 >= stop) begin
          break;
        end
        advance = (($urandom % 100) < ADVANCE_PERCENT);
        if (advance) begin
          position++;
        end
        @(posedge clk);
        #1;
      end
      advance = 1'b0;
    end

    $display("keystream W=%0d: %0d words checked over %0d loads", WIDTH, checked, reloads);
    $display("PASS tb_scrambler_lfsr");
    $finish;
  end

  // watchdog

  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog after %0d words checked", checked);
      end
    end
  end

endmodule
