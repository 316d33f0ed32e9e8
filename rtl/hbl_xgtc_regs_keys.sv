module hbl_xgtc_regs_keys (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      write_strobe,
    input  hbl_xgtc_regs_pkg::word_t                                  word,
    input  hbl_xgtc_regs_pkg::data_t                                  wdata,
    output hbl_xgtc_regs_pkg::data_t                                  rdata,
    output hbl_xgtc_pkg::hbl_key_slot_t [hbl_xgtc_pkg::KEY_SLOTS-1:0] key_slots
);

  import hbl_xgtc_regs_pkg::*;
  import hbl_regs_pkg::hit;

  localparam int unsigned KEY_SLOTS = hbl_xgtc_pkg::KEY_SLOTS;
  localparam int unsigned SLOT_BITS = hbl_xgtc_pkg::KEY_SLOT_BITS;
  localparam int unsigned KEY_BITS = hbl_xgtc_pkg::AES_KEY_BITS;
  localparam int unsigned DATA_INDEX_BITS = $clog2(KEY_DATA_WORDS);

  // access decode

  logic                       data_write;
  logic                       commit;
  logic [DATA_INDEX_BITS-1:0] data_index;
  logic [      SLOT_BITS-1:0] commit_slot;
  logic                       commit_valid;

  assign data_write   = write_strobe && in_window(word, REG_KEY_DATA, KEY_DATA_WORDS);
  assign commit       = write_strobe && hit(word, REG_KEY_COMMIT);
  assign data_index   = DATA_INDEX_BITS'(word - word_of(REG_KEY_DATA));
  assign commit_slot  = wdata[KEY_COMMIT_SLOT_LSB+:SLOT_BITS];
  assign commit_valid = wdata[KEY_COMMIT_VALID_BIT];

  // staging register

  data_t [KEY_DATA_WORDS-1:0] staging;
  logic  [      KEY_BITS-1:0] staged_key;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging <= '0;
    end else if (commit) begin
      staging <= '0;
    end else if (data_write) begin
      staging[data_index] <= wdata;
    end
  end

  // word 0 leads, so key byte 0 is the most significant byte of the key
  always_comb begin
    for (int unsigned index = 0; index < KEY_DATA_WORDS; index++) begin
      staged_key[KEY_BITS-1-DATA_BITS*index-:DATA_BITS] = staging[index];
    end
  end

  // key slots

  // a whole slot is one register, so a frame's first beat never sees half a commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_slots <= '0;
    end else if (commit) begin
      key_slots[commit_slot].valid <= commit_valid;
      key_slots[commit_slot].key   <= commit_valid ? staged_key : '0;
    end
  end

  // read back, valid bits only

  always_comb begin
    rdata = '0;
    if (hit(word, REG_KEY_STATUS)) begin
      for (int unsigned slot = 0; slot < KEY_SLOTS; slot++) begin
        rdata[slot] = key_slots[slot].valid;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar slot = 0; slot < KEY_SLOTS; slot++) begin : g_slot_checks
    ap_slot_on_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(commit && commit_slot == SLOT_BITS'(slot)) |=> $stable(
        key_slots[slot]
    ))
    else $error("key slot %0d changed without a commit", slot);

    ap_cleared_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        !key_slots[slot].valid |-> key_slots[slot].key == '0)
    else $error("key slot %0d holds a key while not valid", slot);
  end

  ap_staging_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> staging == '0)
  else $error("staging key kept after a commit");

  ap_one_key_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && data_write))
  else $error("key data and commit written in one cycle");
`endif

endmodule
