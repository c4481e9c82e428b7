// Assertions on the shared bin store's bank queues, readout port and set flags.
`include "csw_defs.vh"

module csw_bins_checker #(
    parameter LANES = 16,
    parameter AXI_DATA_WIDTH = 256,
    parameter SHARED_BINS = 4096,
    parameter BANKS = 16,
    parameter PRIV_WIDTH = `CSW_PRIV_WIDTH
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    input wire [BANKS-1:0] bank_valid,
    input wire [BANKS-1:0] bank_ready,
    input wire [BANKS-1:0] bank_marker,
    input wire [BANKS-1:0] bank_read_error,
    input wire [BANKS-1:0] bank_set,
    input wire [BANKS*$clog2(SHARED_BINS/BANKS)-1:0] bank_addr,
    input wire [BANKS*(PRIV_WIDTH+2*$clog2(LANES))-1:0] bank_weight,
    input wire [1:0] side_valid,
    input wire side_set,
    input wire [1:0] set_drained,
    input wire [1:0] set_overflow,
    input wire [1:0] set_read_error,
    input wire set_release,
    input wire set_release_id,
    input wire rd_valid,
    input wire rd_set,
    input wire rd_side,
    input wire [$clog2(SHARED_BINS)-1:0] rd_bin,
    input wire rd_data_valid
);

  localparam BANK_ADDR_WIDTH = $clog2(SHARED_BINS / BANKS);
  localparam MERGE_WIDTH = PRIV_WIDTH + 2 * $clog2(LANES);
  localparam WORDS_PER_BEAT = AXI_DATA_WIDTH / `CSW_WORD_WIDTH;

  // INIT
  assert_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) bank_ready == {BANKS{init_done}});
  assert_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);
  assert_side_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) (side_valid != 2'b00) |-> init_done);
  assert_readout_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> init_done);

  // BANK QUEUES
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [BANK_ADDR_WIDTH+MERGE_WIDTH+2:0] payload = {
        bank_marker[bank],
        bank_read_error[bank],
        bank_set[bank],
        bank_addr[bank*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH],
        bank_weight[bank*MERGE_WIDTH+:MERGE_WIDTH]
      };

      assert_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_valid[bank] && !bank_ready[bank] |=> bank_valid[bank]);
      // A registered copy instead of $stable, which Verilator samples
      // wrongly on a wire declared inside a generate loop.
      reg [BANK_ADDR_WIDTH+MERGE_WIDTH+2:0] payload_reg;
      reg waiting_reg;
      always @(posedge clk) begin
        payload_reg <= payload;
        waiting_reg <= rst_n && bank_valid[bank] && !bank_ready[bank];
      end

      assert_payload_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          waiting_reg |-> payload == payload_reg);
      assert_no_entry_into_drained_set :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_valid[bank] && bank_ready[bank] |-> !set_drained[bank_set[bank]]);
    end
  endgenerate

  // SIDE BINS
  assert_no_side_into_drained_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      (side_valid != 2'b00) |-> !set_drained[side_set]);

  // READOUT
  assert_readout_drained :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> set_drained[rd_set]);
  assert_readout_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> (rd_bin % WORDS_PER_BEAT) == 0);
  assert_side_readout_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_side |-> rd_bin < 2);
  assert_readout_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> ##3 rd_data_valid);
  assert_readout_data_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_data_valid |-> $past(rd_valid, 3));

  // SET STATE
  genvar set;
  generate
    for (set = 0; set < 2; set = set + 1) begin : g_set
      wire released = set_release && (set_release_id == set);

      assert_drained_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          set_drained[set] && !released |=> set_drained[set]);
      assert_overflow_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          set_overflow[set] && !released |=> set_overflow[set]);
      assert_read_error_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          set_read_error[set] && !released |=> set_read_error[set]);
      assert_release_clears :
      assert property (@(posedge clk) disable iff (!rst_n)
          set_release && (set_release_id == set) |=>
          !set_drained[set] && !set_overflow[set] && !set_read_error[set]);
    end
  endgenerate

  assert_release_drained :
  assert property (@(posedge clk) disable iff (!rst_n) set_release |-> set_drained[set_release_id]);
  assert_release_idle :
  assert property (@(posedge clk) disable iff (!rst_n) set_release |-> !rd_valid);

endmodule
