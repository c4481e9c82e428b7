`timescale 1ns / 1ps

module tb #(
    parameter SCENARIO = 0
) ();
  import csw_register_pkg::*;

  localparam SCENARIO_SLAVE = 0;
  localparam SCENARIO_QUEUES = 1;
  localparam SCENARIO_OVERLAP = 2;

  localparam WATCHDOG_CYCLES = 200000;
  localparam REGISTER_WORDS = 4;
  localparam QUEUE_DEPTH = 4;
  localparam ENTRY_WIDTH = 20;
  localparam LOW_WIDTH = 12;
  localparam DONE_DEPTH = 4;
  localparam ALLOC_WIDTH = 6;
  localparam RETIRE_WIDTH = 5;

  // CLOCK AND RESET
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.3 clk = !clk;

  // ERRORS AND WATCHDOG
  int errors = 0;
  longint cycle = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors < 40) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("CSW_TEST_RESULT FAIL");
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------
  // REGISTER SLAVE
  // Four byte-writable words at word addresses 0 to 3; every other address
  // answers SLVERR and reads zero.
  // ---------------------------------------------------------------------

  csw_axil_if bus (.clk(clk));
  csw_register_unit_driver driver;

  wire        write_fire;
  wire [ 9:0] write_addr;
  wire [31:0] write_data;
  wire [ 3:0] write_strb;
  wire [ 9:0] read_addr;
  reg  [31:0] registers                                        [0:REGISTER_WORDS-1];
  wire        write_mapped = (write_addr < REGISTER_WORDS);
  wire        read_mapped = (read_addr < REGISTER_WORDS);
  wire [31:0] read_data = read_mapped ? registers[read_addr[1:0]] : 32'd0;
  wire [31:0] merged_word;

  csw_axil_slave #(
      .ADDR_WIDTH(12),
      .DATA_WIDTH(32)
  ) u_slave (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(bus.awaddr),
      .s_axil_awprot(bus.awprot),
      .s_axil_awvalid(bus.awvalid),
      .s_axil_awready(bus.awready),
      .s_axil_wdata(bus.wdata),
      .s_axil_wstrb(bus.wstrb),
      .s_axil_wvalid(bus.wvalid),
      .s_axil_wready(bus.wready),
      .s_axil_bresp(bus.bresp),
      .s_axil_bvalid(bus.bvalid),
      .s_axil_bready(bus.bready),
      .s_axil_araddr(bus.araddr),
      .s_axil_arprot(bus.arprot),
      .s_axil_arvalid(bus.arvalid),
      .s_axil_arready(bus.arready),
      .s_axil_rdata(bus.rdata),
      .s_axil_rresp(bus.rresp),
      .s_axil_rvalid(bus.rvalid),
      .s_axil_rready(bus.rready),
      .write_fire(write_fire),
      .write_addr(write_addr),
      .write_data(write_data),
      .write_strb(write_strb),
      .write_mapped(write_mapped),
      .read_addr(read_addr),
      .read_data(read_data),
      .read_mapped(read_mapped)
  );

  csw_byte_merge #(
      .DATA_WIDTH(32)
  ) u_merge (
      .old_word(registers[write_addr[1:0]]),
      .new_word(write_data),
      .strobe(write_strb),
      .merged_word(merged_word)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < REGISTER_WORDS; i++) registers[i] <= 32'd0;
    end else if (write_fire && write_mapped) begin
      registers[write_addr[1:0]] <= merged_word;
    end
  end

  // Reference words, written when the response is taken
  bit [31:0] model_registers[REGISTER_WORDS];

  function automatic bit [31:0] merge(input bit [31:0] old_word, input bit [31:0] new_word,
                                      input bit [3:0] strobe);
    for (int i = 0; i < 4; i++) if (strobe[i]) old_word[i*8+:8] = new_word[i*8+:8];
    return old_word;
  endfunction

  task automatic write_expect(input bit [11:0] address, input bit [31:0] data,
                              input bit [3:0] strobe);
    bit [1:0] response;
    bit mapped;
    mapped = (address[11:2] < REGISTER_WORDS);
    driver.write(address, data, strobe, response);
    if (response !== (mapped ? RESP_OKAY : RESP_SLVERR))
      fail($sformatf("write 0x%03x answered %0d", address, response));
    if (mapped)
      model_registers[address[3:2]] = merge(model_registers[address[3:2]], data, strobe);
  endtask

  task automatic read_expect(input bit [11:0] address);
    bit [31:0] data;
    bit [1:0] response;
    bit mapped;
    bit [31:0] expected;
    mapped = (address[11:2] < REGISTER_WORDS);
    expected = mapped ? model_registers[address[3:2]] : 32'd0;
    driver.read(address, data, response);
    if (response !== (mapped ? RESP_OKAY : RESP_SLVERR))
      fail($sformatf("read 0x%03x answered %0d", address, response));
    if (data !== expected)
      fail($sformatf("read 0x%03x gave 0x%08x, expected 0x%08x", address, data, expected));
  endtask

  function automatic bit [11:0] random_address();
    bit [11:0] address = 12'($urandom);
    if ($urandom_range(0, 3) != 0) address[11:4] = 8'd0;
    return address;
  endfunction

  task automatic scenario_slave();
    // Every strobe on every word, in order
    for (int word = 0; word < REGISTER_WORDS; word++) begin
      for (int strobe = 0; strobe < 16; strobe++) begin
        write_expect(12'(word * 4), $urandom, 4'(strobe));
        read_expect(12'(word * 4 + $urandom_range(0, 3)));
      end
    end

    // Random accesses, then a write and a read to another word in flight together
    repeat (400) begin
      if ($urandom_range(0, 1)) write_expect(random_address(), $urandom, 4'($urandom));
      else read_expect(random_address());
    end
    repeat (200) begin
      bit [11:0] write_address = random_address();
      bit [11:0] read_address = random_address();
      if (write_address[11:2] == read_address[11:2]) read_address[3:2] = read_address[3:2] + 1'b1;
      fork
        write_expect(write_address, $urandom, 4'($urandom));
        read_expect(read_address);
      join
    end

    // No delays and a fixed order, so requests meet the response of the last one
    driver.valid_delay_max = 0;
    driver.ready_delay_max = 0;
    for (int order = 0; order < 3; order++) begin
      driver.write_order = order;
      repeat (50) begin
        write_expect(random_address(), $urandom, 4'($urandom));
        read_expect(random_address());
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // BUS SCOREBOARD
  // Follows the bus alone. A write takes effect at the edge at which its
  // bvalid rises, and a read returns the words as they are just after the
  // edge that accepted AR. The words behind the slave are compared with the
  // scoreboard every cycle.
  // ---------------------------------------------------------------------

  bit [31:0] bus_words[REGISTER_WORDS];
  bit [11:0] accepted_addresses[$];
  bit [35:0] accepted_words[$];  // strobe and data
  bit [1:0] responses_due[$];
  bit bvalid_before = 0;
  bit bready_before = 0;
  bit address_taken = 0;
  bit data_taken = 0;
  bit [11:0] taken_address;
  bit [35:0] taken_word;
  bit read_due = 0;
  bit [11:0] read_taken_address;
  csw_write_counts writes;

  always @(negedge clk) begin
    #0.1;
    if (!rst_n) begin
      foreach (bus_words[i]) bus_words[i] = 0;
      accepted_addresses.delete();
      accepted_words.delete();
      responses_due.delete();
      bvalid_before = 0;
      bready_before = 0;
      address_taken = 0;
      data_taken = 0;
      read_due = 0;
    end else if (SCENARIO != SCENARIO_QUEUES) begin
      // The write of a response offered at the last edge. A write waits
      // for the last response to be taken, so bvalid is low for a cycle
      // between two responses.
      if (bus.bvalid && bvalid_before && bready_before)
        fail("a response offered at the edge that took the last one");
      if (bus.bvalid && (!bvalid_before || bready_before)) begin
        if (accepted_addresses.size() == 0 || accepted_words.size() == 0) begin
          fail("bvalid rose without a write accepted at an earlier edge");
        end else begin
          bit [11:0] address;
          bit [35:0] word;
          bit mapped;
          address = accepted_addresses.pop_front();
          word = accepted_words.pop_front();
          mapped = (address[11:2] < REGISTER_WORDS);
          if (mapped) bus_words[address[3:2]] = merge(bus_words[address[3:2]], word[31:0], word[35:32]);
          responses_due.push_back(mapped ? RESP_OKAY : RESP_SLVERR);
          writes.performed_count++;
        end
      end

      // Halves accepted at the last edge count from the next edge on
      if (address_taken) accepted_addresses.push_back(taken_address);
      if (data_taken) accepted_words.push_back(taken_word);
      address_taken = 0;
      data_taken = 0;

      for (int i = 0; i < REGISTER_WORDS; i++) begin
        if (registers[i] !== bus_words[i]) begin
          fail($sformatf("word %0d holds 0x%08x, expected 0x%08x", i, registers[i], bus_words[i]));
        end
      end

      if (read_due) begin
        bit mapped;
        mapped = (read_taken_address[11:2] < REGISTER_WORDS);
        driver.read_expected = {mapped, mapped ? bus_words[read_taken_address[3:2]] : 32'd0};
        driver.read_expected_valid = 1;
        read_due = 0;
      end

      // Handshakes of the coming edge
      if (bus.awvalid && bus.awready) begin
        address_taken = 1;
        taken_address = bus.awaddr;
      end
      if (bus.wvalid && bus.wready) begin
        data_taken = 1;
        taken_word = {bus.wstrb, bus.wdata};
      end
      if (bus.bvalid && bus.bready) begin
        if (responses_due.size() == 0) begin
          fail("write response taken with no write in effect");
        end else begin
          bit [1:0] expected;
          expected = responses_due.pop_front();
          if (bus.bresp !== expected)
            fail($sformatf("write response %0d, expected %0d", bus.bresp, expected));
        end
      end
      if (bus.arvalid && bus.arready) begin
        read_due = 1;
        read_taken_address = bus.araddr;
      end
      writes.count();

      bvalid_before = bus.bvalid;
      bready_before = bus.bready;
    end
  end

  // Writes in streams, so the next write is offered while a response waits,
  // with reads of the stream's words and of random words beside them
  task automatic stream_expect(input bit [11:0] address[$], input bit [31:0] data[$],
                               input bit [3:0] strobe[$]);
    bit [11:0] extra_reads[$];
    bit [1:0] response[$];
    foreach (address[k]) extra_reads.push_back(random_address());
    driver.stream_with_reads(address, data, strobe, extra_reads, response);
    foreach (response[k]) begin
      bit mapped;
      mapped = (address[k][11:2] < REGISTER_WORDS);
      if (response[k] !== (mapped ? RESP_OKAY : RESP_SLVERR))
        fail($sformatf("stream write %0d to 0x%03x answered %0d", k, address[k], response[k]));
    end
  endtask

  task automatic scenario_overlap();
    bit [11:0] words[$];
    for (int word = 0; word < REGISTER_WORDS; word++) words.push_back(12'(word * 4));
    driver.hold_sweep(writes, words, 32'hFFFF_FFFF);

    // Random streams with random holds, with reads running beside them
    for (int phase = 0; phase < 4; phase++) begin
      driver.stream_phase(phase);
      repeat (150) begin
        bit [11:0] address[$];
        bit [31:0] data[$];
        bit [3:0] strobe[$];
        repeat ($urandom_range(2, 6)) begin
          address.push_back(random_address());
          data.push_back($urandom);
          strobe.push_back(($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF);
        end
        stream_expect(address, data, strobe);
      end
    end

    writes.check_overlap();
    if (writes.performed_count != writes.response_count)
      fail("writes in effect and responses taken differ");
  endtask

  // ---------------------------------------------------------------------
  // QUEUES
  // Inputs change at the falling edge; just after it the monitor checks the
  // outputs against the reference queues and applies the coming edge.
  // ---------------------------------------------------------------------

  reg                      push = 0;
  reg  [  ENTRY_WIDTH-1:0] push_entry = 0;
  reg                      dispatch = 0;
  wire                     push_dropped;
  wire                     queue_full;
  wire [$clog2(QUEUE_DEPTH):0] queue_count;
  wire [  ENTRY_WIDTH-1:0] head_entry;
  wire                     candidate_load;
  wire                     candidate_valid;
  wire [  ENTRY_WIDTH-1:0] candidate_entry;

  csw_desc_queue #(
      .DEPTH(QUEUE_DEPTH),
      .ENTRY_WIDTH(ENTRY_WIDTH),
      .LOW_WIDTH(LOW_WIDTH)
  ) u_desc_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_entry(push_entry),
      .dispatch(dispatch),
      .push_dropped(push_dropped),
      .queue_full(queue_full),
      .queue_count(queue_count),
      .head_entry(head_entry),
      .candidate_load(candidate_load),
      .candidate_valid(candidate_valid),
      .candidate_entry(candidate_entry)
  );

  reg                     alloc = 0;
  reg  [ ALLOC_WIDTH-1:0] alloc_fields = 0;
  wire                    entry_free;
  reg                     retire_valid = 0;
  reg  [RETIRE_WIDTH-1:0] retire_fields = 0;
  wire                    retire_accept;
  wire [ ALLOC_WIDTH-1:0] retire_alloc_fields;
  reg                     pop = 0;
  wire [$clog2(DONE_DEPTH):0] done_count;
  wire                    busy;
  wire                    head_valid;
  wire [ ALLOC_WIDTH-1:0] head_alloc_fields;
  wire [RETIRE_WIDTH-1:0] head_retire_fields;

  csw_done_queue #(
      .DEPTH(DONE_DEPTH),
      .ALLOC_WIDTH(ALLOC_WIDTH),
      .RETIRE_WIDTH(RETIRE_WIDTH)
  ) u_done_queue (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(alloc),
      .alloc_fields(alloc_fields),
      .entry_free(entry_free),
      .retire_valid(retire_valid),
      .retire_fields(retire_fields),
      .retire_accept(retire_accept),
      .retire_alloc_fields(retire_alloc_fields),
      .pop(pop),
      .done_count(done_count),
      .busy(busy),
      .head_valid(head_valid),
      .head_alloc_fields(head_alloc_fields),
      .head_retire_fields(head_retire_fields)
  );

  // Reference queues
  bit [ENTRY_WIDTH-1:0] model_queue[$];
  bit model_candidate = 0;
  bit [ALLOC_WIDTH-1:0] model_pending[$];
  bit [ALLOC_WIDTH+RETIRE_WIDTH-1:0] model_done[$];
  int dispatches = 0;
  int drops = 0;
  int retirements = 0;
  int pops = 0;

  always @(negedge clk) begin
    #0.1;
    if (!rst_n) begin
      model_queue.delete();
      model_candidate = 0;
      model_pending.delete();
      model_done.delete();
    end else if (SCENARIO == SCENARIO_QUEUES) begin
      bit full;
      bit has_done;

      // Descriptor queue outputs
      if (queue_count !== model_queue.size()) begin
        fail($sformatf("queue count %0d, expected %0d", queue_count, model_queue.size()));
      end
      if (queue_full !== (model_queue.size() == QUEUE_DEPTH)) fail("queue full flag");
      if (candidate_valid !== model_candidate) fail("candidate valid");
      if (model_candidate && candidate_entry !== model_queue[0]) begin
        fail($sformatf("candidate 0x%05x, expected 0x%05x", candidate_entry, model_queue[0]));
      end
      if (model_queue.size() != 0 && head_entry !== model_queue[0]) fail("head entry");
      if (candidate_load !== (!model_candidate && model_queue.size() != 0)) fail("candidate load");

      // Completion queue outputs
      if (done_count !== model_done.size()) begin
        fail($sformatf("done count %0d, expected %0d", done_count, model_done.size()));
      end
      if (busy !== (model_pending.size() != 0)) fail("busy");
      if (entry_free !== (model_pending.size() + model_done.size() < DONE_DEPTH)) fail("entry free");
      if (head_valid !== (model_done.size() != 0)) fail("head valid");
      if (model_done.size() != 0) begin
        if ({head_retire_fields, head_alloc_fields} !== model_done[0]) fail("head record");
      end else if (head_alloc_fields !== 0 || head_retire_fields !== 0) begin
        fail("empty head with a record");
      end
      if (model_pending.size() != 0 && retire_alloc_fields !== model_pending[0]) begin
        fail("retirement meets the wrong entry");
      end
      if (retire_accept !== (retire_valid && model_pending.size() != 0)) fail("retire accept");

      // Events of the coming edge
      full = (model_queue.size() == QUEUE_DEPTH);
      has_done = (model_done.size() != 0);
      if (push_dropped !== (push && full)) fail("push dropped");
      if (dispatch) begin
        void'(model_queue.pop_front());
        model_candidate = 0;
        dispatches++;
      end else if (!model_candidate && model_queue.size() != 0) begin
        model_candidate = 1;
      end
      if (push && !full) model_queue.push_back(push_entry);
      if (push && full) drops++;

      if (retire_valid && model_pending.size() != 0) begin
        model_done.push_back({retire_fields, model_pending.pop_front()});
        retirements++;
      end
      if (alloc) model_pending.push_back(alloc_fields);
      if (pop && has_done) begin
        void'(model_done.pop_front());
        pops++;
      end
    end
  end

  task automatic scenario_queues();
    for (int phase = 0; phase < 6; phase++) begin
      int push_weight = (phase % 3 == 0) ? 80 : (phase % 3 == 1) ? 40 : 15;
      int take_weight = (phase % 3 == 0) ? 15 : (phase % 3 == 1) ? 50 : 85;
      repeat (1500) begin
        @(negedge clk);
        push = ($urandom_range(0, 99) < push_weight);
        push_entry = ENTRY_WIDTH'($urandom);
        dispatch = candidate_valid && ($urandom_range(0, 99) < take_weight);
        alloc = entry_free && ($urandom_range(0, 99) < push_weight);
        alloc_fields = ALLOC_WIDTH'($urandom);
        retire_valid = ($urandom_range(0, 99) < take_weight);
        retire_fields = RETIRE_WIDTH'($urandom);
        pop = ($urandom_range(0, 99) < take_weight);
      end

      // Reset in mid traffic. Push, retirement and pop stay as they were
      // through it, while dispatch and allocation follow their own gates.
      @(negedge clk);
      rst_n = 0;
      dispatch = 0;
      alloc = 0;
      repeat (1 + phase % 2) @(negedge clk);
      rst_n = 1;
    end
    @(negedge clk);
    push = 0;
    dispatch = 0;
    alloc = 0;
    retire_valid = 0;
    pop = 0;
    $display("queues: %0d dispatches, %0d dropped pushes, %0d retirements, %0d pops", dispatches,
             drops, retirements, pops);
    if (dispatches == 0 || drops == 0 || retirements == 0 || pops == 0) begin
      fail("a queue event never happened");
    end
  endtask

  // MAIN
  initial begin
    driver = new(bus);
    writes = new(bus);
    driver.idle();
    repeat (4) @(negedge clk);
    rst_n = 1;
    case (SCENARIO)
      SCENARIO_SLAVE: scenario_slave();
      SCENARIO_OVERLAP: scenario_overlap();
      default: scenario_queues();
    endcase
    repeat (10) @(negedge clk);
    errors += csw_log::errors;
    if (errors == 0) begin
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $display("CSW_TEST_RESULT FAIL");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
