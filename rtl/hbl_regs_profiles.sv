module hbl_regs_profiles #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64
) (
    input  logic                                                      clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // line-side access
    input  logic                                                      write_strobe,
    input  hbl_regs_pkg::word_t                                       word,
    input  hbl_regs_pkg::data_t                                       wdata,
    output hbl_regs_pkg::data_t                                       rdata,
    // table
    input  logic                     [1:0]                            bank_in_use,
    output hbl_pkg::hbl_us_profile_t [1:0][hbl_pkg::MAX_PROFILES-1:0] profiles,
    output logic                                                      active_bank,
    output logic                                                      pending
);

  import hbl_regs_pkg::*;

  localparam int unsigned PROFILES = Cfg.profiles;

  typedef logic [PROFILE_INDEX_BITS-1:0] index_t;
  typedef logic [PROFILE_FIELD_BITS-1:0] field_t;

  // decode

  // only the index and field bits of the address are read here
  /* verilator lint_off UNUSEDSIGNAL */
  addr_t  addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   profile_hit;
  index_t index;
  field_t field;
  logic   shadow_bank;
  logic   table_write;
  logic   commit;

  assign addr = addr_of(word);
  assign profile_hit = is_profile_register(Cfg, word);
  assign index = addr[$clog2(PROFILE_STRIDE)+:PROFILE_INDEX_BITS];
  assign field = addr[2+:PROFILE_FIELD_BITS];
  assign shadow_bank = !active_bank;
  assign pending = bank_in_use[shadow_bank];

  // a grant that still refers to the shadow bank freezes it and the commit
  assign table_write = write_strobe && profile_hit && !pending;
  assign commit = write_strobe && (word == word_of(
      REG_PROFILE_BANK
  )) && wdata[BANK_COMMIT_BIT] && !pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank <= 1'b0;
    end else if (commit) begin
      active_bank <= shadow_bank;
    end
  end

  // two banks of the build's entries

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar p = 0; p < hbl_pkg::MAX_PROFILES; p++) begin : g_entry
      if (p < PROFILES) begin : g_used
        logic entry_write;

        assign entry_write = table_write && (shadow_bank == 1'(b)) && (index == index_t'(p));

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            profiles[b][p] <= '0;
          end else if (entry_write) begin
            unique case (field)
              field_t'(PROFILE_PREAMBLE_HI >> 2): profiles[b][p].preamble[63:32] <= wdata;
              field_t'(PROFILE_PREAMBLE_LO >> 2): profiles[b][p].preamble[31:0] <= wdata;
              field_t'(PROFILE_REPEATS >> 2):
              profiles[b][p].repeats <= wdata[hbl_pkg::REPEAT_BITS-1:0];
              field_t'(PROFILE_DELIMITER_HI >> 2): profiles[b][p].delimiter[63:32] <= wdata;
              field_t'(PROFILE_DELIMITER_LO >> 2): profiles[b][p].delimiter[31:0] <= wdata;
              // profile_hit is low for fields 5 to 7
              /* verilator coverage_off */
              default: ;
              /* verilator coverage_on */
            endcase
          end
        end
      end else begin : g_unused
        assign profiles[b][p] = '0;
      end
    end
  end

  // reads see the shadow bank

  hbl_pkg::hbl_us_profile_t entry;

  assign entry = profiles[shadow_bank][index];

  always_comb begin
    rdata = '0;
    if (profile_hit) begin
      unique case (field)
        field_t'(PROFILE_PREAMBLE_HI >> 2):  rdata = entry.preamble[63:32];
        field_t'(PROFILE_PREAMBLE_LO >> 2):  rdata = entry.preamble[31:0];
        field_t'(PROFILE_REPEATS >> 2):      rdata[hbl_pkg::REPEAT_BITS-1:0] = entry.repeats;
        field_t'(PROFILE_DELIMITER_HI >> 2): rdata = entry.delimiter[63:32];
        field_t'(PROFILE_DELIMITER_LO >> 2): rdata = entry.delimiter[31:0];
        // profile_hit is low for fields 5 to 7
        /* verilator coverage_off */
        default:                             rdata = '0;
        /* verilator coverage_on */
      endcase
    end
  end

`ifndef SYNTHESIS
  ap_commit_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(active_bank) |-> $past(!pending))
  else $error("bank committed while a grant refers to the shadow bank");

  hbl_pkg::hbl_us_profile_t [hbl_pkg::MAX_PROFILES-1:0] shadow_table;

  assign shadow_table = profiles[shadow_bank];

  ap_shadow_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      pending
  ) && $stable(
      active_bank
  ) |-> $stable(
      shadow_table
  ))
  else $error("shadow bank changed while a grant refers to it");
`endif

endmodule
