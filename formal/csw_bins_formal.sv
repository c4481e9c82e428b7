// Shared bin unit at two banks and eight bins, with a reference value per set and bin.
`include "csw_defs.vh"

module csw_bins_formal #(
    parameter LANES = 2,
    parameter AXI_DATA_WIDTH = 64,
    parameter SHARED_BINS = 8,
    parameter BANKS = 2,
    parameter REFERENCE_WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    // FREE INPUTS
    input wire [                                  BANKS-1:0] bank_valid,
    input wire [                                  BANKS-1:0] bank_marker,
    input wire [                                  BANKS-1:0] bank_read_error,
    input wire [                                  BANKS-1:0] bank_set,
    input wire [        BANKS*$clog2(SHARED_BINS/BANKS)-1:0] bank_addr,
    input wire [BANKS*(`CSW_PRIV_WIDTH+2*$clog2(LANES))-1:0] bank_weight,
    input wire [                                        1:0] side_valid,
    input wire                                               side_set,
    input wire [    2*(`CSW_PRIV_WIDTH+2*$clog2(LANES))-1:0] side_weight,
    input wire                                               set_release,
    input wire                                               set_release_id,
    input wire                                               rd_valid,
    input wire                                               rd_set,
    input wire                                               rd_side,
    input wire [                        $clog2(SHARED_BINS)-1:0] rd_bin
);

  localparam BIN_WIDTH = `CSW_BIN_WIDTH;
  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam BANK_INDEX_WIDTH = $clog2(BANKS);
  localparam BANK_ADDR_WIDTH = $clog2(SHARED_BINS / BANKS);
  localparam MERGE_WIDTH = `CSW_PRIV_WIDTH + 2 * $clog2(LANES);
  localparam WORDS_PER_BEAT = AXI_DATA_WIDTH / `CSW_WORD_WIDTH;
  localparam ACCOUNTS = SHARED_BINS + 2;
  localparam LATENCY = `CSW_READOUT_LATENCY;

  // FAILURES SEEN IN SIMULATION
  // The simulator counts failed properties here so that the testbench can judge the run.
  integer failures = 0;

`ifdef FORMAL
`define CSW_FORMAL_FAIL
`else
`define CSW_FORMAL_FAIL else begin failures = failures + 1; $error("%m failed"); end
`endif

  // UNIT UNDER PROOF
  wire                                    init_done;
  wire [                       BANKS-1:0] bank_ready;
  wire [                             1:0] set_drained;
  wire [                             1:0] set_overflow;
  wire [                             1:0] set_read_error;
  wire                                    rd_data_valid;
  wire [WORDS_PER_BEAT*BIN_WIDTH-1:0] rd_data;

  csw_bins #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .SHARED_BINS(SHARED_BINS),
      .BANKS(BANKS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .bank_valid(bank_valid),
      .bank_ready(bank_ready),
      .bank_marker(bank_marker),
      .bank_read_error(bank_read_error),
      .bank_set(bank_set),
      .bank_addr(bank_addr),
      .bank_weight(bank_weight),
      .side_valid(side_valid),
      .side_set(side_set),
      .side_weight(side_weight),
      .set_drained(set_drained),
      .set_overflow(set_overflow),
      .set_read_error(set_read_error),
      .set_release(set_release),
      .set_release_id(set_release_id),
      .rd_valid(rd_valid),
      .rd_set(rd_set),
      .rd_side(rd_side),
      .rd_bin(rd_bin),
      .rd_data_valid(rd_data_valid),
      .rd_data(rd_data)
  );

  // RESET
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire checking = rst_n && started_reg;

`ifdef FORMAL
  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end
`endif

  wire [BANKS-1:0] bank_fire = bank_valid & bank_ready;

  // SET PHASES
  // A bank is closed for a set once it has taken the set's marker, until the set is
  // released. Readout follows the drain, and release follows the readout.
  reg [2*BANKS-1:0] closed_reg;  // bit set*BANKS+bank
  integer phase_set;
  integer phase_bank;

  always @(posedge clk) begin
    for (phase_set = 0; phase_set < 2; phase_set = phase_set + 1) begin
      for (phase_bank = 0; phase_bank < BANKS; phase_bank = phase_bank + 1) begin
        if (!rst_n || (set_release && set_release_id == phase_set)) begin
          closed_reg[phase_set*BANKS+phase_bank] <= 1'b0;
        end else if (bank_fire[phase_bank] && bank_marker[phase_bank] &&
                     bank_set[phase_bank] == phase_set) begin
          closed_reg[phase_set*BANKS+phase_bank] <= 1'b1;
        end
      end
    end
  end

  // INPUT RULES
  // Weights are -1, 0 and +1, so no bin reaches the clamp within the proof. An entry or
  // side update of a set comes only while its bank (for a side update, every bank) is still
  // open for the set, and side updates only after init. Reads and releases address a
  // drained set. The read address is a bin, or a side bin with rd_side.
  reg inputs_legal;
  reg [MERGE_WIDTH-1:0] rule_weight;
  integer rule_bank;
  integer rule_class;

  function weight_small;
    input [MERGE_WIDTH-1:0] weight;
    begin
      weight_small = (weight == {MERGE_WIDTH{1'b0}}) ||
          (weight == {{(MERGE_WIDTH - 1) {1'b0}}, 1'b1}) || (weight == {MERGE_WIDTH{1'b1}});
    end
  endfunction

  always @(*) begin
    inputs_legal = 1'b1;
    for (rule_bank = 0; rule_bank < BANKS; rule_bank = rule_bank + 1) begin
      if (bank_valid[rule_bank] && !bank_marker[rule_bank] &&
          (!weight_small(bank_weight[rule_bank*MERGE_WIDTH+:MERGE_WIDTH]) ||
           closed_reg[bank_set[rule_bank]*BANKS+rule_bank])) begin
        inputs_legal = 1'b0;
      end
      if (bank_valid[rule_bank] && bank_marker[rule_bank] && closed_reg[bank_set[rule_bank]*BANKS+rule_bank]) begin
        inputs_legal = 1'b0;
      end
    end
    for (rule_class = 0; rule_class < 2; rule_class = rule_class + 1) begin
      if (side_valid[rule_class] &&
          (!init_done || !weight_small(side_weight[rule_class*MERGE_WIDTH+:MERGE_WIDTH]) ||
           closed_reg[side_set*BANKS+:BANKS] != {BANKS{1'b0}})) begin
        inputs_legal = 1'b0;
      end
    end
    if (rd_valid && (!init_done || !set_drained[rd_set] || (rd_side && rd_bin > 1))) begin
      inputs_legal = 1'b0;
    end
    if (set_release && !set_drained[set_release_id]) begin
      inputs_legal = 1'b0;
    end
  end

  assume_inputs : assume property (@(posedge clk) !checking || inputs_legal) `CSW_FORMAL_FAIL;

  // REFERENCE VALUES
  // Sum of the updates of every bin and side bin of each set since it was last read.
  reg [REFERENCE_WIDTH-1:0] reference_reg[0:1][0:ACCOUNTS-1];
  reg [REFERENCE_WIDTH-1:0] reference_next[0:1][0:ACCOUNTS-1];
  reg [REFERENCE_WIDTH-1:0] read_value;
  integer ref_set;
  integer ref_account;
  integer ref_bank;
  integer ref_class;
  integer read_account;

  always @(*) begin
    for (ref_set = 0; ref_set < 2; ref_set = ref_set + 1) begin
      for (ref_account = 0; ref_account < ACCOUNTS; ref_account = ref_account + 1) begin
        reference_next[ref_set][ref_account] = reference_reg[ref_set][ref_account];
      end
    end
    for (ref_bank = 0; ref_bank < BANKS; ref_bank = ref_bank + 1) begin
      if (bank_fire[ref_bank] && !bank_marker[ref_bank]) begin
        ref_account = {bank_addr[ref_bank*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH],
                       ref_bank[BANK_INDEX_WIDTH-1:0]};
        reference_next[bank_set[ref_bank]][ref_account] =
            reference_next[bank_set[ref_bank]][ref_account] +
            bank_weight[ref_bank*MERGE_WIDTH+:REFERENCE_WIDTH];
      end
    end
    for (ref_class = 0; ref_class < 2; ref_class = ref_class + 1) begin
      if (side_valid[ref_class]) begin
        reference_next[side_set][SHARED_BINS+ref_class] =
            reference_next[side_set][SHARED_BINS+ref_class] +
            side_weight[ref_class*MERGE_WIDTH+:REFERENCE_WIDTH];
      end
    end

    // a read returns the bin and clears it
    read_account = rd_side ? SHARED_BINS + rd_bin[0] : rd_bin;
    read_value = reference_reg[rd_set][read_account];
    if (rd_valid) begin
      reference_next[rd_set][read_account] = {REFERENCE_WIDTH{1'b0}};
    end
  end

  always @(posedge clk) begin
    for (ref_set = 0; ref_set < 2; ref_set = ref_set + 1) begin
      for (ref_account = 0; ref_account < ACCOUNTS; ref_account = ref_account + 1) begin
        if (!rst_n) begin
          reference_reg[ref_set][ref_account] <= {REFERENCE_WIDTH{1'b0}};
        end else begin
          reference_reg[ref_set][ref_account] <= reference_next[ref_set][ref_account];
        end
      end
    end
  end

  // EXPECTED READ DATA
  reg [LATENCY-1:0] expect_valid_reg;
  reg [REFERENCE_WIDTH-1:0] expect_value_reg[0:LATENCY-1];
  integer expect_stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_valid_reg <= {LATENCY{1'b0}};
    end else begin
      expect_valid_reg <= {expect_valid_reg[LATENCY-2:0], rd_valid};
    end
    expect_value_reg[0] <= read_value;
    for (expect_stage = 1; expect_stage < LATENCY; expect_stage = expect_stage + 1) begin
      expect_value_reg[expect_stage] <= expect_value_reg[expect_stage-1];
    end
  end

  wire [BIN_WIDTH-1:0] expected = $signed(expect_value_reg[LATENCY-1]);

  // PROPERTIES
  assert_read_valid : assert property (@(posedge clk) !checking ||
      rd_data_valid == expect_valid_reg[LATENCY-1]) `CSW_FORMAL_FAIL;
  assert_read_value : assert property (@(posedge clk) !checking || !expect_valid_reg[LATENCY-1] ||
      rd_data[0+:BIN_WIDTH] == expected) `CSW_FORMAL_FAIL;
  assert_drained : assert property (@(posedge clk) !checking ||
      ((!set_drained[0] || (&closed_reg[0+:BANKS])) && (!set_drained[1] || (&closed_reg[BANKS+:BANKS])))) `CSW_FORMAL_FAIL;
  assert_no_clamp : assert property (@(posedge clk) !checking || set_overflow == 2'b00) `CSW_FORMAL_FAIL;

  // reach a read of a bin that holds updates
  cover_read : cover property (@(posedge clk) checking && expect_valid_reg[LATENCY-1] &&
      expected != {BIN_WIDTH{1'b0}});

endmodule
