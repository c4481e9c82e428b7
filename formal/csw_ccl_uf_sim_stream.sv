// Random legal jobs and record backpressure for one union-find formal harness.
`include "csw_ccl_defs.vh"

module csw_ccl_uf_sim_stream #(
    parameter MAX_WIDTH = 8,
    parameter PROGRESS = 0
) (
    input wire clk,
    input wire rst_n,

    // HARNESS STATE
    input wire job_ready,
    input wire init_done,
    input wire job_open,
    input wire stream_open,
    input wire run_ready,

    // HARNESS INPUTS
    output logic                                    job_push,
    output logic                                    job_connect8,
    output logic                                    run_valid,
    output logic [     `CSW_CCL_RUN_KIND_WIDTH-1:0] run_kind,
    output logic                                    run_read_error,
    output logic [        `CSW_CCL_COORD_WIDTH-1:0] run_start,
    output logic [        `CSW_CCL_COORD_WIDTH-1:0] run_end,
    output logic [     `CSW_CCL_ROW_AREA_WIDTH-1:0] run_area,
    output logic [    `CSW_CCL_ROW_SUM_X_WIDTH-1:0] run_sum_x,
    output logic [   `CSW_CCL_ROW_SUM_X2_WIDTH-1:0] run_sum_x2,
    output logic [`CSW_CCL_ROW_SUM_VALUE_WIDTH-1:0] run_sum_value,
    output logic                                    rec_ready
);

  typedef struct packed {
    logic [1:0]  kind;
    logic        read_error;
    logic [11:0] start;
    logic [11:0] stop;
    logic [12:0] area;
    logic [22:0] sum_x;
    logic [34:0] sum_x2;
    logic [27:0] sum_value;
  } entry_t;

  entry_t entries[$];
  int push_percent = 50;
  int offer_percent = 100;
  int ready_percent = 100;
  int density = 50;
  int error_percent = 5;
  int jobs_pushed = 0;
  int epoch_cycles = 0;

  task automatic pick_rates();
    push_percent = $urandom_range(10, 100);
    offer_percent = PROGRESS ? 100 : $urandom_range(20, 100);
    ready_percent = PROGRESS ? 100 : $urandom_range(10, 100);
    density = $urandom_range(10, 90);
    error_percent = $urandom_range(0, 10);
  endtask

  // One job: rows of random pixels cut into runs, a ROW_END after each row and the marker,
  // or a marker with a read error after a random entry.
  task automatic build_job();
    int height;
    int width;
    int x;
    int start;
    int value_sum;
    int x2_sum;
    int x_sum;
    int cut;
    entry_t entry;
    entries.delete();
    height = $urandom_range(1, 6);
    width = $urandom_range(1, MAX_WIDTH);
    for (int row = 0; row < height; row++) begin
      x = 0;
      while (x < width) begin
        if ($urandom_range(99) < density) begin
          start = x;
          value_sum = 0;
          x_sum = 0;
          x2_sum = 0;
          while (x < width && (x == start || $urandom_range(99) < density)) begin
            value_sum += $urandom_range(7);
            x_sum += x;
            x2_sum += x * x;
            x++;
          end
          entry = '0;
          entry.kind = `CSW_CCL_RUN_RUN;
          entry.start = 12'(start);
          entry.stop = 12'(x - 1);
          entry.area = 13'(x - start);
          entry.sum_x = 23'(x_sum);
          entry.sum_x2 = 35'(x2_sum);
          entry.sum_value = 28'(value_sum);
          entries.push_back(entry);
        end
        x++;
      end
      entry = '0;
      entry.kind = `CSW_CCL_RUN_ROW_END;
      entries.push_back(entry);
    end
    entry = '0;
    entry.kind = `CSW_CCL_RUN_MARKER;
    if ($urandom_range(99) < error_percent) begin
      cut = $urandom_range(entries.size());
      while (entries.size() > cut) void'(entries.pop_back());
      entry.read_error = 1'b1;
    end
    entries.push_back(entry);
  endtask

  // DRIVER
  always @(posedge clk) begin
    epoch_cycles <= epoch_cycles + 1;
    if (epoch_cycles % 2000 == 0) pick_rates();
    job_push <= 1'b0;
    rec_ready <= ($urandom_range(99) < ready_percent);
    if (!rst_n) begin
      entries.delete();
      run_valid <= 1'b0;
    end else begin
      if (run_valid && run_ready) begin
        void'(entries.pop_front());
        run_valid <= 1'b0;
      end
      if (!job_open && !job_push && job_ready && init_done && $urandom_range(99) < push_percent)
          begin
        build_job();
        job_push <= 1'b1;
        job_connect8 <= $urandom_range(1);
        jobs_pushed++;
      end
      if ((!run_valid || run_ready) && (stream_open || (job_push && job_ready)) &&
          entries.size() != 0 && $urandom_range(99) < offer_percent) begin
        run_valid <= 1'b1;
        run_kind <= entries[0].kind;
        run_read_error <= entries[0].read_error;
        run_start <= entries[0].start;
        run_end <= entries[0].stop;
        run_area <= entries[0].area;
        run_sum_x <= entries[0].sum_x;
        run_sum_x2 <= entries[0].sum_x2;
        run_sum_value <= entries[0].sum_value;
      end
    end
  end

  initial begin
    job_push = 1'b0;
    job_connect8 = 1'b0;
    run_valid = 1'b0;
    run_kind = '0;
    run_read_error = 1'b0;
    run_start = '0;
    run_end = '0;
    run_area = '0;
    run_sum_x = '0;
    run_sum_x2 = '0;
    run_sum_value = '0;
    rec_ready = 1'b0;
  end

endmodule
