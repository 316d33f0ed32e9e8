module tb_hec_decoder;

  localparam int TAG_BITS = 16;
  localparam int FIELD_BITS = hbl_pkg::SFC_BITS;
  localparam int MAX_VECTORS = 65_536;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int IDLE_PERCENT = 10;

  localparam logic [3:0] CLASS_VALID = 4'd0;
  localparam logic [3:0] CLASS_FAIL = 4'd1;
  localparam logic [3:0] CLASS_ANY = 4'd2;

  // clock, reset, dut

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  // the reset is asynchronous in the design and a disable condition in assertions
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic in_valid;
  logic [TAG_BITS-1:0] in_tag;
  logic [63:0] in_code;
  logic out_valid;
  logic [TAG_BITS-1:0] out_tag;
  logic [FIELD_BITS-1:0] out_field;
  logic out_ok;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hbl_hec_decoder #(
      .TAG_BITS(TAG_BITS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .in_code  (in_code),
      .out_valid(out_valid),
      .out_tag  (out_tag),
      .out_field(out_field),
      .out_ok   (out_ok)
  );

  // vectors

  logic [127:0] vector_mem[MAX_VECTORS];
  logic [31:0] count_mem[1];
  int vector_count;
  int sent;
  int checked;
  int corrected_count;
  int detected_count;
  int any_valid_count;
  int any_fail_count;
  int expected_queue[$];

  initial begin
    string dir;
    if (!$value$plusargs("vectors=%s", dir)) begin
      $fatal(1, "no +vectors=DIR given");
    end
    $readmemh({dir, "/hec_count.hex"}, count_mem);
    vector_count = int'(count_mem[0]);
    if (vector_count <= 0 || vector_count > MAX_VECTORS) begin
      $fatal(1, "bad vector count %0d", vector_count);
    end
    $readmemh({dir, "/hec_vectors.hex"}, vector_mem, 0, vector_count - 1);
  end

  // stimulus

  initial begin
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_tag = '0;
    in_code = '0;
    sent = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    while (sent < vector_count) begin
      #1;
      if (($urandom % 100) < IDLE_PERCENT) begin
        in_valid = 1'b0;
        in_code  = {$urandom, $urandom};
      end else begin
        in_valid = 1'b1;
        in_tag   = TAG_BITS'(sent);
        in_code  = vector_mem[sent][127:64];
        expected_queue.push_back(sent);
        sent++;
      end
      @(posedge clk);
    end
    #1 in_valid = 1'b0;
  end

  // cover points: bit errors in each checked code, by class

  function automatic logic [63:0] hec_structure(logic [FIELD_BITS-1:0] field);
    logic [11:0] remainder;
    logic feedback;
    logic [63:0] structure;
    remainder = '0;
    for (int i = FIELD_BITS - 1; i >= 0; i--) begin
      feedback  = field[i] ^ remainder[11];
      remainder = {remainder[10:0], 1'b0};
      if (feedback) remainder ^= 12'h539;
    end
    structure = {field, remainder, 1'b0};
    structure[0] = ^structure;
    return structure;
  endfunction

  int unsigned cover_flips;

  covergroup cg_hec_flips;
    cp_flips: coverpoint cover_flips {
      bins flips_0 = {0};
      bins flips_1 = {1};
      bins flips_2 = {2};
      bins flips_3 = {3};
      bins flips_4 = {4};
    }
  endgroup

  cg_hec_flips hec_flips = new;

  // checker

  initial
    forever begin
      @(posedge clk);
      if (rst_n && out_valid) begin
        int index;
        logic [3:0] kind;
        logic [FIELD_BITS-1:0] field;
        if (expected_queue.size() == 0) begin
          $fatal(1, "result with nothing sent");
        end
        index = expected_queue.pop_front();
        kind  = vector_mem[index][63:60];
        field = vector_mem[index][FIELD_BITS-1:0];
        cover_flips = $countones(vector_mem[index][127:64] ^ hec_structure(field));
        hec_flips.sample();
        if (out_tag != TAG_BITS'(index)) begin
          $fatal(1, "vector %0d: tag %0h", index, out_tag);
        end
        case (kind)
          CLASS_VALID: begin
            if (out_ok !== 1'b1 || out_field !== field) begin
              $fatal(1, "vector %0d: code %016h gave ok %b field %013h, expected %013h", index,
                     vector_mem[index][127:64], out_ok, out_field, field);
            end
            corrected_count++;
          end
          CLASS_FAIL: begin
            if (out_ok !== 1'b0) begin
              $fatal(1, "vector %0d: three errors in %016h not detected (field %013h)", index,
                     vector_mem[index][127:64], out_field);
            end
            detected_count++;
          end
          CLASS_ANY: begin
            if (out_ok === 1'b1) begin
              any_valid_count++;
            end else if (out_ok === 1'b0) begin
              any_fail_count++;
            end else begin
              $fatal(1, "vector %0d: unknown outcome", index);
            end
          end
          default: $fatal(1, "vector %0d: bad class %0d", index, kind);
        endcase
        checked++;
      end
    end

  // end and watchdog

  initial begin
    int cycles;
    cycles = 0;
    while (checked < vector_count || vector_count == 0) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: %0d of %0d vectors checked", checked, vector_count);
      end
    end
    repeat (8) @(posedge clk);
    if (out_valid || expected_queue.size() != 0) begin
      $fatal(1, "extra results after the last vector");
    end
    $display("hec: %0d valid patterns corrected, %0d triple errors detected", corrected_count,
             detected_count);
    $display("hec: four errors gave %0d valid and %0d failed", any_valid_count, any_fail_count);
    $display("PASS tb_hec_decoder");
    $finish;
  end

endmodule
