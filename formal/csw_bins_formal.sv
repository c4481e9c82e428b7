// Shared bin unit at two banks and eight bins, with a saturating reference per set and bin.
`include "csw_defs.vh"

module csw_bins_formal #(
    parameter LANES = 2,
    parameter AXI_DATA_WIDTH = 64,
    parameter SHARED_BINS = 8,
    parameter BANKS = 2,
    parameter PRIV_WIDTH = 2,
    parameter BIN_WIDTH = 6,
    parameter CHECK = 15,  // property groups to prove, see PROPERTIES
    parameter ASSUME = 0  // groups proved in other tasks and assumed here
) (
    input wire clk,
    input wire rst_n,

    // FREE INPUTS
    input wire [                              BANKS-1:0] bank_valid,
    input wire [                              BANKS-1:0] bank_marker,
    input wire [                              BANKS-1:0] bank_read_error,
    input wire [                              BANKS-1:0] bank_set,
    input wire [    BANKS*$clog2(SHARED_BINS/BANKS)-1:0] bank_addr,
    input wire [BANKS*(PRIV_WIDTH+2*$clog2(LANES))-1:0] bank_weight,
    input wire [                                    1:0] side_valid,
    input wire                                           side_set,
    input wire [    2*(PRIV_WIDTH+2*$clog2(LANES))-1:0] side_weight,
    input wire                                           set_release,
    input wire                                           set_release_id,
    input wire                                           rd_valid,
    input wire                                           rd_set,
    input wire                                           rd_side,
    input wire [                $clog2(SHARED_BINS)-1:0] rd_bin
);

  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam BANK_INDEX_WIDTH = $clog2(BANKS);
  localparam BANK_BINS = SHARED_BINS / BANKS;
  localparam BANK_ADDR_WIDTH = $clog2(BANK_BINS);
  localparam MERGE_WIDTH = PRIV_WIDTH + 2 * $clog2(LANES);
  localparam WORDS_PER_BEAT = AXI_DATA_WIDTH / `CSW_WORD_WIDTH;
  localparam ACCOUNTS = SHARED_BINS + 2;
  localparam LATENCY = `CSW_READOUT_LATENCY;
  localparam STAGES = 4;  // read, access, add, write

  // FAILURES SEEN IN SIMULATION
  // The simulator counts failed properties here so that the testbench can judge the run.
  integer failures = 0;

`ifdef FORMAL
`define CSW_FORMAL_FAIL
`else
`define CSW_FORMAL_FAIL else begin failures = failures + 1; $error("%m failed"); end
`endif

  // UNIT UNDER PROOF
  wire                                init_done;
  wire [                   BANKS-1:0] bank_ready;
  wire [                         1:0] set_drained;
  wire [                         1:0] set_overflow;
  wire [                         1:0] set_read_error;
  wire                                rd_data_valid;
  wire [WORDS_PER_BEAT*BIN_WIDTH-1:0] rd_data;

  csw_bins #(
      .LANES(LANES),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .SHARED_BINS(SHARED_BINS),
      .BANKS(BANKS),
      .PRIV_WIDTH(PRIV_WIDTH),
      .BIN_WIDTH(BIN_WIDTH)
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
  // Weights are free. An entry or side update of a set comes only while its bank (for a
  // side update, every bank) is still open for the set, and side updates only after init.
  // Reads and releases address a drained set. The read address is a bin, or a side bin
  // with rd_side.
  reg inputs_legal;
  integer rule_bank;
  integer rule_class;

  always @(*) begin
    inputs_legal = 1'b1;
    for (rule_bank = 0; rule_bank < BANKS; rule_bank = rule_bank + 1) begin
      if (bank_valid[rule_bank] && closed_reg[bank_set[rule_bank]*BANKS+rule_bank]) begin
        inputs_legal = 1'b0;
      end
    end
    for (rule_class = 0; rule_class < 2; rule_class = rule_class + 1) begin
      if (side_valid[rule_class] &&
          (!init_done || closed_reg[side_set*BANKS+:BANKS] != {BANKS{1'b0}})) begin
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

  // SATURATING ADD
  // The reference follows the clamp of the specification: a sum outside the signed bin
  // range takes the nearer limit.
  function automatic [BIN_WIDTH:0] add_clamped;  // {clamped, value}
    input [BIN_WIDTH-1:0] value;
    input [MERGE_WIDTH-1:0] weight;
    reg [BIN_WIDTH:0] sum;
    begin
      sum = $signed(value) + $signed(weight);
      if (sum[BIN_WIDTH] != sum[BIN_WIDTH-1]) begin
        add_clamped = {1'b1, sum[BIN_WIDTH], {(BIN_WIDTH - 1) {!sum[BIN_WIDTH]}}};
      end else begin
        add_clamped = {1'b0, sum[BIN_WIDTH-1:0]};
      end
    end
  endfunction

  // REFERENCE VALUES
  // Clamped sum of the updates of every bin and side bin of each set since it was last
  // read, and per set whether any of them clamped since the last release.
  reg [BIN_WIDTH-1:0] reference_reg[0:1][0:ACCOUNTS-1];
  reg [BIN_WIDTH-1:0] reference_next[0:1][0:ACCOUNTS-1];
  reg [1:0] clamped_reg;
  reg [1:0] clamped_next;
  reg [BIN_WIDTH-1:0] read_value;
  reg [BIN_WIDTH:0] ref_sum;
  reg [BANKS-1:0] entry_clamps;
  reg [BANKS*BIN_WIDTH-1:0] entry_before;
  reg [BANKS*BIN_WIDTH-1:0] entry_after;
  integer ref_set;
  integer ref_account;
  integer ref_bank;
  integer ref_class;
  integer read_account;
  integer store_set;
  integer store_account;

  always @(*) begin
    for (ref_set = 0; ref_set < 2; ref_set = ref_set + 1) begin
      for (ref_account = 0; ref_account < ACCOUNTS; ref_account = ref_account + 1) begin
        reference_next[ref_set][ref_account] = reference_reg[ref_set][ref_account];
      end
    end
    clamped_next = clamped_reg;
    for (ref_bank = 0; ref_bank < BANKS; ref_bank = ref_bank + 1) begin
      ref_account = {bank_addr[ref_bank*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH],
                     ref_bank[BANK_INDEX_WIDTH-1:0]};
      ref_sum = add_clamped(reference_reg[bank_set[ref_bank]][ref_account],
                            bank_weight[ref_bank*MERGE_WIDTH+:MERGE_WIDTH]);
      entry_before[ref_bank*BIN_WIDTH+:BIN_WIDTH] = reference_reg[bank_set[ref_bank]][ref_account];
      entry_after[ref_bank*BIN_WIDTH+:BIN_WIDTH] = ref_sum[BIN_WIDTH-1:0];
      entry_clamps[ref_bank] = ref_sum[BIN_WIDTH];
      if (bank_fire[ref_bank] && !bank_marker[ref_bank]) begin
        reference_next[bank_set[ref_bank]][ref_account] = ref_sum[BIN_WIDTH-1:0];
        if (ref_sum[BIN_WIDTH]) begin
          clamped_next[bank_set[ref_bank]] = 1'b1;
        end
      end
    end
    for (ref_class = 0; ref_class < 2; ref_class = ref_class + 1) begin
      if (side_valid[ref_class]) begin
        ref_sum = add_clamped(reference_reg[side_set][SHARED_BINS+ref_class],
                              side_weight[ref_class*MERGE_WIDTH+:MERGE_WIDTH]);
        reference_next[side_set][SHARED_BINS+ref_class] = ref_sum[BIN_WIDTH-1:0];
        if (ref_sum[BIN_WIDTH]) begin
          clamped_next[side_set] = 1'b1;
        end
      end
    end
    if (set_release) begin
      clamped_next[set_release_id] = 1'b0;
    end

    // a read returns the bin and clears it
    read_account = rd_side ? SHARED_BINS + rd_bin[0] : rd_bin;
    read_value = reference_reg[rd_set][read_account];
    if (rd_valid) begin
      reference_next[rd_set][read_account] = {BIN_WIDTH{1'b0}};
    end
  end

  // This block takes loop variables of its own, because a variable shared with the block
  // above gets two drivers in the formal flow, which tied the address of bank 1 to 1.
  always @(posedge clk) begin
    for (store_set = 0; store_set < 2; store_set = store_set + 1) begin
      for (store_account = 0; store_account < ACCOUNTS; store_account = store_account + 1) begin
        if (!rst_n) begin
          reference_reg[store_set][store_account] <= {BIN_WIDTH{1'b0}};
        end else begin
          reference_reg[store_set][store_account] <= reference_next[store_set][store_account];
        end
      end
    end
    if (!rst_n) begin
      clamped_reg <= 2'b00;
    end else begin
      clamped_reg <= clamped_next;
    end
  end

  // EXPECTED READ DATA
  reg [LATENCY-1:0] expect_valid_reg;
  reg [BIN_WIDTH-1:0] expect_value_reg[0:LATENCY-1];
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

  wire [BIN_WIDTH-1:0] expected = expect_value_reg[LATENCY-1];

  // ENTRIES IN FLIGHT
  // Each update in a bank pipeline carries the reference value of its bin before and after
  // it, and whether it clamped. Stage 0 is the read stage and stage 3 the write stage.
  reg [BIN_WIDTH-1:0] before_reg[0:BANKS-1][0:STAGES-1];
  reg [BIN_WIDTH-1:0] after_reg[0:BANKS-1][0:STAGES-1];
  reg clamps_reg[0:BANKS-1][0:STAGES-1];
  integer flight_bank;
  integer flight_stage;

  always @(posedge clk) begin
    for (flight_bank = 0; flight_bank < BANKS; flight_bank = flight_bank + 1) begin
      before_reg[flight_bank][0] <= entry_before[flight_bank*BIN_WIDTH+:BIN_WIDTH];
      after_reg[flight_bank][0] <= entry_after[flight_bank*BIN_WIDTH+:BIN_WIDTH];
      clamps_reg[flight_bank][0] <= entry_clamps[flight_bank];
      for (flight_stage = 1; flight_stage < STAGES; flight_stage = flight_stage + 1) begin
        before_reg[flight_bank][flight_stage] <= before_reg[flight_bank][flight_stage-1];
        after_reg[flight_bank][flight_stage] <= after_reg[flight_bank][flight_stage-1];
        clamps_reg[flight_bank][flight_stage] <= clamps_reg[flight_bank][flight_stage-1];
      end
    end
  end

  // BANK STATE BY NUMBER
  wire stage_valid[0:BANKS-1][0:STAGES-1];
  wire stage_marker[0:BANKS-1][0:STAGES-1];
  wire stage_set[0:BANKS-1][0:STAGES-1];
  wire [BANK_ADDR_WIDTH-1:0] stage_addr[0:BANKS-1][0:STAGES-1];
  wire [BIN_WIDTH-1:0] stored[0:BANKS-1][0:1][0:BANK_BINS-1];
  wire [MERGE_WIDTH-1:0] stage_weight[0:BANKS-1][0:STAGES-2];
  wire write_clamp[0:BANKS-1];
  wire [BIN_WIDTH-1:0] add_operand[0:BANKS-1];
  wire [BIN_WIDTH-1:0] write_value[0:BANKS-1];
  wire add_clamp[0:BANKS-1];
  wire [BANKS-1:0] done[0:1];
  wire [BIN_WIDTH-1:0] read_stored[0:BANKS-1][0:1];  // RAM read register
  wire bank_readout_set[0:BANKS-1];
  wire [BIN_WIDTH-1:0] side_stored[0:3];

  genvar bank;
  genvar set;
  genvar word;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      assign stage_valid[bank][0] = dut.g_bank[bank].u_bank.read_valid_reg;
      assign stage_valid[bank][1] = dut.g_bank[bank].u_bank.access_valid_reg;
      assign stage_valid[bank][2] = dut.g_bank[bank].u_bank.add_valid_reg;
      assign stage_valid[bank][3] = dut.g_bank[bank].u_bank.write_valid_reg;
      assign stage_marker[bank][0] = dut.g_bank[bank].u_bank.read_marker_reg;
      assign stage_marker[bank][1] = dut.g_bank[bank].u_bank.access_marker_reg;
      assign stage_marker[bank][2] = dut.g_bank[bank].u_bank.add_marker_reg;
      assign stage_marker[bank][3] = dut.g_bank[bank].u_bank.write_marker_reg;
      assign stage_set[bank][0] = dut.g_bank[bank].u_bank.read_set_reg;
      assign stage_set[bank][1] = dut.g_bank[bank].u_bank.access_set_reg;
      assign stage_set[bank][2] = dut.g_bank[bank].u_bank.add_set_reg;
      assign stage_set[bank][3] = dut.g_bank[bank].u_bank.write_set_reg;
      assign stage_addr[bank][0] = dut.g_bank[bank].u_bank.read_addr_reg;
      assign stage_addr[bank][1] = dut.g_bank[bank].u_bank.access_addr_reg;
      assign stage_addr[bank][2] = dut.g_bank[bank].u_bank.add_addr_reg;
      assign stage_addr[bank][3] = dut.g_bank[bank].u_bank.write_addr_reg;
      assign stage_weight[bank][0] = dut.g_bank[bank].u_bank.read_weight_reg;
      assign stage_weight[bank][1] = dut.g_bank[bank].u_bank.access_weight_reg;
      assign stage_weight[bank][2] = dut.g_bank[bank].u_bank.add_weight_reg;
      assign write_clamp[bank] = dut.g_bank[bank].u_bank.write_clamp_reg;
      assign add_operand[bank] = dut.g_bank[bank].u_bank.add_operand;
      assign add_clamp[bank] = dut.g_bank[bank].u_bank.add_clamp;
      assign write_value[bank] = dut.g_bank[bank].u_bank.write_value;
      assign bank_readout_set[bank] = dut.g_bank[bank].u_bank.readout_set_reg;
      for (set = 0; set < 2; set = set + 1) begin : g_set
        assign done[set][bank] = dut.g_set_state[set].done_reg[bank];
        assign read_stored[bank][set] = dut.g_bank[bank].u_bank.g_set[set].u_ram.g_flops.read_reg;
        for (word = 0; word < BANK_BINS; word = word + 1) begin : g_word
          assign stored[bank][set][word] = dut.g_bank[bank].u_bank.g_set[set].u_ram.g_flops.storage[word];
        end
      end
    end
    for (word = 0; word < 4; word = word + 1) begin : g_side_word
      assign side_stored[word] = dut.g_side[word].value_reg;
    end
  endgenerate

  // BIN CHAINS
  // For every bin, the stored value, then each update in flight from the oldest, must
  // start from the value the one before it left, and the youngest must leave the
  // reference value. A readout in flight clears its bin first.
  wire readout_bins = dut.readout_valid_reg && !dut.readout_side_reg;
  wire readout_set = dut.readout_set_reg;
  wire [BIN_INDEX_WIDTH-1:0] readout_bin = dut.readout_bin_reg;
  reg chains_hold;
  reg operands_hold;
  reg readout_holds;
  reg [BIN_WIDTH-1:0] chain_value;
  reg [BIN_WIDTH:0] side_sum;
  integer chain_bank;
  integer chain_set;
  integer chain_word;
  integer chain_stage;
  integer chain_side;

  always @(*) begin
    chains_hold = 1'b1;
    readout_holds = 1'b1;
    for (chain_bank = 0; chain_bank < BANKS; chain_bank = chain_bank + 1) begin
      for (chain_set = 0; chain_set < 2; chain_set = chain_set + 1) begin
        for (chain_word = 0; chain_word < BANK_BINS; chain_word = chain_word + 1) begin
          chain_value = stored[chain_bank][chain_set][chain_word];
          if (readout_bins && readout_set == chain_set &&
              readout_bin == {chain_word[BANK_ADDR_WIDTH-1:0], chain_bank[BANK_INDEX_WIDTH-1:0]}) begin
            if (chain_value != expect_value_reg[0]) begin
              readout_holds = 1'b0;
            end
            chain_value = {BIN_WIDTH{1'b0}};
          end
          for (chain_stage = STAGES - 1; chain_stage >= 0; chain_stage = chain_stage - 1) begin
            if (stage_valid[chain_bank][chain_stage] && !stage_marker[chain_bank][chain_stage] &&
                stage_set[chain_bank][chain_stage] == chain_set &&
                stage_addr[chain_bank][chain_stage] == chain_word) begin
              if (before_reg[chain_bank][chain_stage] != chain_value) begin
                chains_hold = 1'b0;
              end
              chain_value = after_reg[chain_bank][chain_stage];
            end
          end
          if (chain_value != reference_reg[chain_set][{chain_word[BANK_ADDR_WIDTH-1:0],
                                                       chain_bank[BANK_INDEX_WIDTH-1:0]}]) begin
            chains_hold = 1'b0;
          end
        end
      end
    end

    // side bins, with the registered update applied
    for (chain_set = 0; chain_set < 2; chain_set = chain_set + 1) begin
      for (chain_side = 0; chain_side < 2; chain_side = chain_side + 1) begin
        chain_value = side_stored[2*chain_set+chain_side];
        if (dut.side_valid_reg[chain_side] && dut.side_set_reg == chain_set) begin
          side_sum = add_clamped(chain_value,
                                 dut.side_weight_reg[chain_side*MERGE_WIDTH+:MERGE_WIDTH]);
          chain_value = side_sum[BIN_WIDTH-1:0];
        end
        if (dut.side_hit[chain_side] && readout_set == chain_set) begin
          if (side_stored[2*chain_set+chain_side] != expect_value_reg[0]) begin
            readout_holds = 1'b0;
          end
          chain_value = {BIN_WIDTH{1'b0}};
        end
        if (chain_value != reference_reg[chain_set][SHARED_BINS+chain_side]) begin
          chains_hold = 1'b0;
        end
      end
    end

    // each update leaves the clamped sum of the value before it and its weight, the
    // operand of an update in the add stage is that value, and the write stage writes the sum
    operands_hold = 1'b1;
    for (chain_bank = 0; chain_bank < BANKS; chain_bank = chain_bank + 1) begin
      for (chain_stage = 0; chain_stage < STAGES - 1; chain_stage = chain_stage + 1) begin
        if (stage_valid[chain_bank][chain_stage] && !stage_marker[chain_bank][chain_stage] &&
            {clamps_reg[chain_bank][chain_stage], after_reg[chain_bank][chain_stage]} !=
            add_clamped(before_reg[chain_bank][chain_stage], stage_weight[chain_bank][chain_stage])) begin
          operands_hold = 1'b0;
        end
      end
      if (stage_valid[chain_bank][3] && !stage_marker[chain_bank][3] &&
          write_clamp[chain_bank] != clamps_reg[chain_bank][3]) begin
        operands_hold = 1'b0;
      end
      if (stage_valid[chain_bank][2] && !stage_marker[chain_bank][2] &&
          (add_operand[chain_bank] != before_reg[chain_bank][2] ||
           add_clamp[chain_bank] != clamps_reg[chain_bank][2])) begin
        operands_hold = 1'b0;
      end
      if (stage_valid[chain_bank][3] && !stage_marker[chain_bank][3] &&
          write_value[chain_bank] != after_reg[chain_bank][3]) begin
        operands_hold = 1'b0;
      end
    end
  end

  // READOUT PIPELINE
  // A read in flight matches the expected one, and a cycle before its data the RAM or side
  // read register holds the expected value.
  reg pipe_holds;
  integer pipe_bank;
  integer pipe_set;

  always @(*) begin
    pipe_holds = 1'b1;
    if (expect_valid_reg[1] && dut.readout_side_delay_reg[0] &&
        dut.side_read_reg[0] != expect_value_reg[1]) begin
      pipe_holds = 1'b0;
    end
    for (pipe_bank = 0; pipe_bank < BANKS; pipe_bank = pipe_bank + 1) begin
      for (pipe_set = 0; pipe_set < 2; pipe_set = pipe_set + 1) begin
        if (expect_valid_reg[1] && !dut.readout_side_delay_reg[0] &&
            dut.readout_group_delay_reg[0] == pipe_bank && bank_readout_set[pipe_bank] == pipe_set &&
            read_stored[pipe_bank][pipe_set] != expect_value_reg[1]) begin
          pipe_holds = 1'b0;
        end
      end
    end
  end

  // OVERFLOW FLAGS
  // A set's flag is the reference flag once every clamp in flight has reached it.
  reg [1:0] clamps_in_flight;
  reg [1:0] flags_hold;
  reg [1:0] overflow_seen_reg;
  reg [1:0] released_reg;
  integer flag_bank;
  integer flag_stage;
  integer flag_side;

  always @(*) begin
    clamps_in_flight = 2'b00;
    for (flag_bank = 0; flag_bank < BANKS; flag_bank = flag_bank + 1) begin
      for (flag_stage = 0; flag_stage < STAGES; flag_stage = flag_stage + 1) begin
        if (stage_valid[flag_bank][flag_stage] && !stage_marker[flag_bank][flag_stage] &&
            clamps_reg[flag_bank][flag_stage]) begin
          clamps_in_flight[stage_set[flag_bank][flag_stage]] = 1'b1;
        end
      end
    end
    for (flag_side = 0; flag_side < 2; flag_side = flag_side + 1) begin
      if (dut.side_clamp[flag_side]) begin
        clamps_in_flight[0] = 1'b1;
      end
      if (dut.side_clamp[2+flag_side]) begin
        clamps_in_flight[1] = 1'b1;
      end
    end
    flags_hold[0] = (clamped_reg[0] == (set_overflow[0] || clamps_in_flight[0]));
    flags_hold[1] = (clamped_reg[1] == (set_overflow[1] || clamps_in_flight[1]));
  end

  always @(posedge clk) begin
    overflow_seen_reg <= set_overflow;
    released_reg <= {2{!rst_n}} | {set_release && set_release_id, set_release && !set_release_id};
  end

  // DRAIN ORDER
  // A bank holds an update or a marker of a set only while it is open for the set, or
  // behind that set's marker, and it has retired the marker only once it is closed and
  // holds nothing more of the set. Nothing of a set is in a bank while it is read out.
  reg order_holds;
  reg marker_behind;
  integer order_bank;
  integer order_set;
  integer order_stage;

  always @(*) begin
    order_holds = 1'b1;
    for (order_bank = 0; order_bank < BANKS; order_bank = order_bank + 1) begin
      for (order_set = 0; order_set < 2; order_set = order_set + 1) begin
        marker_behind = 1'b0;
        for (order_stage = 0; order_stage < STAGES; order_stage = order_stage + 1) begin
          if (stage_valid[order_bank][order_stage] && stage_set[order_bank][order_stage] == order_set) begin
            if (stage_marker[order_bank][order_stage]) begin
              if (marker_behind || !closed_reg[order_set*BANKS+order_bank]) begin
                order_holds = 1'b0;
              end
              marker_behind = 1'b1;
            end else if (closed_reg[order_set*BANKS+order_bank] && !marker_behind) begin
              order_holds = 1'b0;
            end
            if (done[order_set][order_bank] || (dut.readout_valid_reg && readout_set == order_set)) begin
              order_holds = 1'b0;
            end
          end
        end
        if (done[order_set][order_bank] && !closed_reg[order_set*BANKS+order_bank]) begin
          order_holds = 1'b0;
        end
        if (set_drained[order_set] && !done[order_set][order_bank]) begin
          order_holds = 1'b0;
        end
        if (closed_reg[order_set*BANKS+order_bank] && !done[order_set][order_bank] && !marker_behind) begin
          order_holds = 1'b0;
        end
      end
    end
  end

  // INIT
  // Until init is done nothing has entered, and the words below the init address and the
  // side bins are clear.
  reg init_holds;
  integer init_bank;
  integer init_set;
  integer init_word;

  always @(*) begin
    init_holds = 1'b1;
    if (!init_done) begin
      if (clamped_reg != 2'b00 || closed_reg != {2 * BANKS{1'b0}} || dut.readout_valid_reg ||
          dut.side_valid_reg != 2'b00) begin
        init_holds = 1'b0;
      end
      for (init_bank = 0; init_bank < BANKS; init_bank = init_bank + 1) begin
        for (init_set = 0; init_set < 2; init_set = init_set + 1) begin
          if (done[init_set][init_bank]) begin
            init_holds = 1'b0;
          end
          for (init_word = 0; init_word < BANK_BINS; init_word = init_word + 1) begin
            if (init_word < dut.init_addr_reg &&
                stored[init_bank][init_set][init_word] != {BIN_WIDTH{1'b0}}) begin
              init_holds = 1'b0;
            end
          end
        end
        for (init_set = 0; init_set < STAGES; init_set = init_set + 1) begin
          if (stage_valid[init_bank][init_set]) begin
            init_holds = 1'b0;
          end
        end
      end
      for (init_set = 0; init_set < 2; init_set = init_set + 1) begin
        for (init_word = 0; init_word < ACCOUNTS; init_word = init_word + 1) begin
          if (reference_reg[init_set][init_word] != {BIN_WIDTH{1'b0}}) begin
            init_holds = 1'b0;
          end
        end
      end
      for (init_word = 0; init_word < 4; init_word = init_word + 1) begin
        if (dut.init_addr_reg != {BANK_ADDR_WIDTH{1'b0}} && side_stored[init_word] != {BIN_WIDTH{1'b0}}) begin
          init_holds = 1'b0;
        end
      end
    end
  end

  // PROPERTIES
  // Four groups, so that each can be proved in a task of its own with the groups before it
  // assumed: 0 drain order and init, 1 bin chains and operands, 2 readout, 3 overflow flags.
  wire pipe_valid_holds = (expect_valid_reg == {dut.readout_valid_delay_reg, dut.readout_valid_reg});
  wire drained_holds = (!set_drained[0] || (&closed_reg[0+:BANKS])) &&
      (!set_drained[1] || (&closed_reg[BANKS+:BANKS]));
  wire read_valid_holds = (rd_data_valid == expect_valid_reg[LATENCY-1]);
  wire read_value_holds = !expect_valid_reg[LATENCY-1] || rd_data[0+:BIN_WIDTH] == expected;
  wire reported_holds = (!set_drained[0] || set_overflow[0] == clamped_reg[0]) &&
      (!set_drained[1] || set_overflow[1] == clamped_reg[1]);
  wire sticky_holds = ((set_overflow | released_reg) & overflow_seen_reg) == overflow_seen_reg;
  wire [3:0] groups_hold = {
    flags_hold == 2'b11 && reported_holds && sticky_holds,
    readout_holds && pipe_holds && read_value_holds,
    (!init_done || chains_hold) && operands_hold,
    order_holds && init_holds && drained_holds && pipe_valid_holds && read_valid_holds
  };

  generate
    if (CHECK[0]) begin : g_control
      assert_read_valid : assert property (@(posedge clk) !checking || read_valid_holds) `CSW_FORMAL_FAIL;
      assert_drained : assert property (@(posedge clk) !checking || drained_holds) `CSW_FORMAL_FAIL;
      assert_order : assert property (@(posedge clk) !checking || order_holds) `CSW_FORMAL_FAIL;
      assert_init : assert property (@(posedge clk) !checking || init_holds) `CSW_FORMAL_FAIL;
      assert_readout_valid : assert property (@(posedge clk) !checking || pipe_valid_holds) `CSW_FORMAL_FAIL;
    end
    if (CHECK[1]) begin : g_chains
      assert_chains : assert property (@(posedge clk) !checking || !init_done || chains_hold) `CSW_FORMAL_FAIL;
      assert_operands : assert property (@(posedge clk) !checking || operands_hold) `CSW_FORMAL_FAIL;
    end
    if (CHECK[2]) begin : g_readout
      assert_read_value : assert property (@(posedge clk) !checking || read_value_holds) `CSW_FORMAL_FAIL;
      assert_readout : assert property (@(posedge clk) !checking || readout_holds) `CSW_FORMAL_FAIL;
      assert_readout_pipe : assert property (@(posedge clk) !checking || pipe_holds) `CSW_FORMAL_FAIL;
    end
    if (CHECK[3]) begin : g_flags
      assert_overflow_reported : assert property (@(posedge clk) !checking || reported_holds) `CSW_FORMAL_FAIL;
      assert_overflow_sticky : assert property (@(posedge clk) !checking || sticky_holds) `CSW_FORMAL_FAIL;
      assert_flags : assert property (@(posedge clk) !checking || flags_hold == 2'b11) `CSW_FORMAL_FAIL;
    end
    if (ASSUME != 0) begin : g_assumed
      assume_groups : assume property (@(posedge clk) !checking || (groups_hold & ASSUME) == ASSUME) `CSW_FORMAL_FAIL;
    end
  endgenerate

  // REACHABILITY
  // Updates to one bin 1 to 4 cycles apart meet the forwarding paths (add, write and last
  // write), and 5 apart the RAM. A read returns a bin that holds updates, a clamped bin of
  // a flagged set, and a bin of one set while an update to the same bin of the other set
  // is in flight.
  localparam [BIN_WIDTH-1:0] BIN_MAX = {1'b0, {(BIN_WIDTH - 1) {1'b1}}};
  localparam [BIN_WIDTH-1:0] BIN_MIN = {1'b1, {(BIN_WIDTH - 1) {1'b0}}};

  reg [4:0] spacing_seen;
  reg [BANK_ADDR_WIDTH:0] last_update_reg[0:STAGES];  // {valid, addr} of bank 0, set 0
  reg crossing;
  integer shift_stage;
  integer seen_stage;

  always @(posedge clk) begin
    last_update_reg[0] <= {rst_n && bank_fire[0] && !bank_marker[0] && !bank_set[0],
                           bank_addr[0+:BANK_ADDR_WIDTH]};
    for (shift_stage = 1; shift_stage <= STAGES; shift_stage = shift_stage + 1) begin
      last_update_reg[shift_stage] <= {rst_n && last_update_reg[shift_stage-1][BANK_ADDR_WIDTH],
                                       last_update_reg[shift_stage-1][BANK_ADDR_WIDTH-1:0]};
    end
  end

  always @(*) begin
    for (seen_stage = 0; seen_stage <= STAGES; seen_stage = seen_stage + 1) begin
      spacing_seen[seen_stage] = bank_fire[0] && !bank_marker[0] && !bank_set[0] &&
          last_update_reg[seen_stage] == {1'b1, bank_addr[0+:BANK_ADDR_WIDTH]};
    end
    crossing = 1'b0;
    for (seen_stage = 0; seen_stage < STAGES; seen_stage = seen_stage + 1) begin
      if (readout_bins && stage_valid[0][seen_stage] && !stage_marker[0][seen_stage] &&
          stage_set[0][seen_stage] != readout_set &&
          readout_bin == {stage_addr[0][seen_stage], 1'b0}) begin
        crossing = 1'b1;
      end
    end
  end

  cover_spacing_1 : cover property (@(posedge clk) checking && spacing_seen[0]);
  cover_spacing_2 : cover property (@(posedge clk) checking && spacing_seen[1]);
  cover_spacing_3 : cover property (@(posedge clk) checking && spacing_seen[2]);
  cover_spacing_4 : cover property (@(posedge clk) checking && spacing_seen[3]);
  cover_spacing_5 : cover property (@(posedge clk) checking && spacing_seen[4]);
  cover_read : cover property (@(posedge clk) checking && expect_valid_reg[LATENCY-1] &&
      expected != {BIN_WIDTH{1'b0}});
  cover_read_clamped : cover property (@(posedge clk) checking && expect_valid_reg[LATENCY-1] &&
      (expected == BIN_MAX || expected == BIN_MIN) && set_overflow != 2'b00);
  cover_read_crossing : cover property (@(posedge clk) checking && crossing);

  // UPDATES AT EVERY ADDRESS
  genvar cover_bank;
  genvar cover_addr;
  generate
    for (cover_bank = 0; cover_bank < BANKS; cover_bank = cover_bank + 1) begin : g_cover_bank
      for (cover_addr = 0; cover_addr < BANK_BINS; cover_addr = cover_addr + 1) begin : g_cover_addr
        cover_update_addr : cover property (@(posedge clk) checking && bank_fire[cover_bank] &&
            !bank_marker[cover_bank] &&
            bank_addr[cover_bank*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH] == cover_addr);
      end
    end
  endgenerate

endmodule
