// Register slave drivers and error log shared by the testbenches.
package csw_register_pkg;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  // ERROR LOG
  class csw_log;
    static int errors = 0;
    static int shown  = 0;

    static function void error(string message);
      errors++;
      if (shown < 40) $display("CSW_ERROR %s", message);
      shown++;
    endfunction
  endclass

  // REGISTER SLAVE DRIVER
  class csw_register_driver;
    virtual csw_axil_if vif;
    bit random_order = 0;

    function new(virtual csw_axil_if vif);
      this.vif = vif;
    endfunction

    task idle();
      vif.awvalid <= 0;
      vif.wvalid  <= 0;
      vif.bready  <= 0;
      vif.arvalid <= 0;
      vif.rready  <= 0;
      vif.awaddr  <= 0;
      vif.awprot  <= 0;
      vif.wdata   <= 0;
      vif.wstrb   <= 0;
      vif.araddr  <= 0;
      vif.arprot  <= 0;
    endtask

    // With immediate set the request is driven in the current cycle
    task write(int address, bit [31:0] data, bit [3:0] strobe, output bit [1:0] response,
               input bit immediate = 0);
      bit address_done = 0;
      bit data_done = 0;
      bit response_done = 0;
      int address_delay = 0;
      int data_delay = 0;
      if (random_order) begin
        address_delay = $urandom_range(0, 2);
        data_delay = $urandom_range(0, 2);
      end
      if (!immediate) @(posedge vif.clk);
      vif.awaddr  <= address[11:0];
      vif.awprot  <= 3'($urandom());
      vif.wdata   <= data;
      vif.wstrb   <= strobe;
      vif.bready  <= 1;
      vif.awvalid <= (address_delay == 0);
      vif.wvalid  <= (data_delay == 0);
      while (!(address_done && data_done && response_done)) begin
        bit address_fire;
        bit data_fire;
        bit response_fire;
        @(negedge vif.clk);
        address_fire = vif.awvalid && vif.awready;
        data_fire = vif.wvalid && vif.wready;
        response_fire = vif.bvalid && vif.bready;
        if (response_fire) response = vif.bresp;
        if (response_fire && !(address_done && data_done)) begin
          csw_log::error($sformatf("register write %h answered before address and data", address
                             ));
        end
        @(posedge vif.clk);
        if (address_fire) begin
          address_done = 1;
          vif.awvalid <= 0;
        end
        if (data_fire) begin
          data_done = 1;
          vif.wvalid <= 0;
        end
        if (response_fire) response_done = 1;
        if (address_delay > 0) begin
          address_delay--;
          if (address_delay == 0) vif.awvalid <= 1;
        end
        if (data_delay > 0) begin
          data_delay--;
          if (data_delay == 0) vif.wvalid <= 1;
        end
      end
      vif.bready <= 0;
    endtask

    task read(int address, output bit [31:0] data, output bit [1:0] response,
              input bit immediate = 0);
      bit done = 0;
      if (!immediate) @(posedge vif.clk);
      vif.araddr  <= address[11:0];
      vif.arprot  <= 3'($urandom());
      vif.arvalid <= 1;
      vif.rready  <= 1;
      while (!done) begin
        bit address_fire;
        bit data_fire;
        @(negedge vif.clk);
        address_fire = vif.arvalid && vif.arready;
        data_fire = vif.rvalid && vif.rready;
        if (data_fire) begin
          data = vif.rdata;
          response = vif.rresp;
        end
        @(posedge vif.clk);
        if (address_fire) vif.arvalid <= 0;
        if (data_fire) done = 1;
      end
      vif.rready <= 0;
    endtask

    task write_okay(int address, bit [31:0] data);
      bit [1:0] response;
      write(address, data, 4'hF, response);
      if (response != RESP_OKAY) begin
        csw_log::error($sformatf("write of %h to %h answered %0d", data, address, response));
      end
    endtask

    task read_okay(int address, output bit [31:0] data);
      bit [1:0] response;
      read(address, data, response);
      if (response != RESP_OKAY) begin
        csw_log::error($sformatf("read of %h answered %0d", address, response));
      end
    endtask

    task expect_value(int address, bit [31:0] expected, string name);
      bit [31:0] value;
      read_okay(address, value);
      if (value != expected) begin
        csw_log::error($sformatf("%s reads %h, expected %h", name, value, expected));
      end
    endtask
  endclass

  // WRITE COUNTS
  // Handshakes on the write channels, with a copy taken at the edge that
  // accepts each read. The testbench counts its own performed writes.
  class csw_write_counts;
    virtual csw_axil_if vif;
    int address_count = 0;
    int data_count = 0;
    int performed_count = 0;
    int response_count = 0;
    int accepted_while_waiting = 0;  // address or data accepted while a response waits
    int refused_while_waiting = 0;  // cycles with an address or data refused while one waits

    // Counts at the edge that accepted the last read
    int read_performed_count = 0;
    int read_response_count = 0;
    int read_address_count = 0;
    int read_data_count = 0;

    function new(virtual csw_axil_if vif);
      this.vif = vif;
    endfunction

    // Handshakes of the coming edge
    function void count();
      bit waiting;
      waiting = vif.bvalid && !vif.bready;
      if (vif.awvalid && vif.awready) address_count++;
      if (vif.wvalid && vif.wready) data_count++;
      if (waiting && (vif.awvalid && vif.awready || vif.wvalid && vif.wready))
        accepted_while_waiting++;
      if (waiting && (vif.awvalid && !vif.awready || vif.wvalid && !vif.wready))
        refused_while_waiting++;
      if (vif.bvalid && vif.bready) response_count++;
      if (vif.arvalid && vif.arready) begin
        read_performed_count = performed_count;
        read_response_count = response_count;
        read_address_count = address_count;
        read_data_count = data_count;
      end
    endfunction

    // Both cases must have come up in the streams
    function void check_overlap();
      $display("writes: %0d performed, %0d accepted while a response waited, %0d cycles refused while one waited",
               performed_count, accepted_while_waiting, refused_while_waiting);
      if (accepted_while_waiting == 0)
        csw_log::error("no address or data accepted while a response waited");
      if (refused_while_waiting == 0)
        csw_log::error("no third write offered while a write waited behind a response");
    endfunction
  endclass

  // REGISTER UNIT DRIVER
  // The register unit testbenches drive from the falling edge, with random
  // valid and ready delays and a random order of write address and data, and
  // check that every response is held until it is taken. The testbench's
  // monitor gives the driver the expected read when the slave accepts the
  // address.
  class csw_register_unit_driver;
    virtual csw_axil_if vif;
    int ready_delay_max = 2;
    int valid_delay_max = 2;
    int write_order = -1;  // address and data order, random when negative

    // Write streams
    int hold_min = 0;  // cycles bready stays low once bvalid is seen
    int hold_max = 8;
    int gap_max = 1;  // idle cycles before each address and each data, at random

    // Expected read, with the mapped flag in bit 32
    bit [32:0] read_expected;
    bit read_expected_valid = 0;

    function new(virtual csw_axil_if vif);
      this.vif = vif;
    endfunction

    // Master outputs low, as in reset
    function void idle();
      vif.awvalid = 0;
      vif.wvalid  = 0;
      vif.arvalid = 0;
      vif.bready  = 0;
      vif.rready  = 0;
      vif.awaddr  = 0;
      vif.awprot  = 0;
      vif.wdata   = 0;
      vif.wstrb   = 0;
      vif.araddr  = 0;
      vif.arprot  = 0;
    endfunction

    task write(input bit [11:0] address, input bit [31:0] data, input bit [3:0] strobe,
               output bit [1:0] response);
      int order;
      order = (write_order < 0) ? $urandom_range(0, 2) : write_order;
      @(negedge vif.clk);
      fork
        begin
          if (order == 2) repeat ($urandom_range(1, valid_delay_max + 1)) @(negedge vif.clk);
          vif.awaddr  = address;
          vif.awprot  = 3'($urandom());
          vif.awvalid = 1;
          do @(posedge vif.clk); while (!vif.awready);
          @(negedge vif.clk);
          vif.awvalid = 0;
          vif.awaddr  = 12'($urandom());
        end
        begin
          if (order == 1) repeat ($urandom_range(1, valid_delay_max + 1)) @(negedge vif.clk);
          vif.wdata  = data;
          vif.wstrb  = strobe;
          vif.wvalid = 1;
          do @(posedge vif.clk); while (!vif.wready);
          @(negedge vif.clk);
          vif.wvalid = 0;
          vif.wdata  = $urandom();
          vif.wstrb  = 4'($urandom());
        end
      join
      while (!vif.bvalid) @(negedge vif.clk);
      repeat ($urandom_range(0, ready_delay_max)) begin
        @(negedge vif.clk);
        if (!vif.bvalid) csw_log::error($sformatf("bvalid dropped before bready at %0t", $time));
      end
      vif.bready = 1;
      response = vif.bresp;
      @(negedge vif.clk);
      vif.bready = 0;
    endtask

    // Writes in order, each address and data offered as soon as the last
    // ones are accepted, whether or not the last response has been taken.
    // AXI4-Lite lets the slave accept them while a response waits. The
    // responses come back in order.
    task write_stream(input bit [11:0] address[$], input bit [31:0] data[$],
                      input bit [3:0] strobe[$], output bit [1:0] response[$]);
      int count;
      int address_count;
      int data_count;
      bit [1:0] taken[$];
      count = address.size();
      address_count = 0;
      data_count = 0;
      @(negedge vif.clk);
      fork
        for (int k = 0; k < count; k++) begin
          repeat ($urandom_range(0, gap_max)) @(negedge vif.clk);
          vif.awaddr  = address[k];
          vif.awprot  = 3'($urandom());
          vif.awvalid = 1;
          do @(posedge vif.clk); while (!vif.awready);
          address_count++;
          @(negedge vif.clk);
          vif.awvalid = 0;
          vif.awaddr  = 12'($urandom());
        end
        for (int k = 0; k < count; k++) begin
          repeat ($urandom_range(0, gap_max)) @(negedge vif.clk);
          vif.wdata  = data[k];
          vif.wstrb  = strobe[k];
          vif.wvalid = 1;
          do @(posedge vif.clk); while (!vif.wready);
          data_count++;
          @(negedge vif.clk);
          vif.wvalid = 0;
          vif.wdata  = $urandom();
          vif.wstrb  = 4'($urandom());
        end
        for (int k = 0; k < count; k++) begin
          bit [1:0] held;
          while (!vif.bvalid) @(negedge vif.clk);
          if (address_count <= k || data_count <= k) begin
            csw_log::error($sformatf("write %0d of a stream answered before its address and data",
                                     k));
          end
          held = vif.bresp;
          repeat ($urandom_range(hold_min, hold_max)) begin
            @(negedge vif.clk);
            if (!vif.bvalid || vif.bresp !== held) begin
              csw_log::error($sformatf("write response dropped or changed before bready at %0t",
                                       $time));
            end
          end
          vif.bready = 1;
          taken.push_back(vif.bresp);
          @(negedge vif.clk);
          vif.bready = 0;
        end
      join
      response = taken;
    endtask

    // The data and response are taken in the cycle of the handshake.
    task read(input bit [11:0] address, output bit [31:0] data, output bit [1:0] response);
      @(negedge vif.clk);
      repeat ($urandom_range(0, valid_delay_max)) @(negedge vif.clk);
      vif.araddr  = address;
      vif.arprot  = 3'($urandom());
      vif.arvalid = 1;
      do @(posedge vif.clk); while (!vif.arready);
      @(negedge vif.clk);
      vif.arvalid = 0;
      vif.araddr  = 12'($urandom());
      while (!vif.rvalid) @(negedge vif.clk);
      repeat ($urandom_range(0, ready_delay_max)) begin
        @(negedge vif.clk);
        if (!vif.rvalid) csw_log::error($sformatf("rvalid dropped before rready at %0t", $time));
      end
      vif.rready = 1;
      data = vif.rdata;
      response = vif.rresp;
      @(negedge vif.clk);
      vif.rready = 0;
    endtask

    // A read checked against the expected word of its accepting edge
    task read_expect(input bit [11:0] address, output bit [31:0] data, output bit [1:0] response);
      read(address, data, response);
      if (!read_expected_valid) begin
        csw_log::error($sformatf("read 0x%03x returned data without an expected value", address));
      end else begin
        if (response !== (read_expected[32] ? RESP_OKAY : RESP_SLVERR)) begin
          csw_log::error($sformatf("read 0x%03x: response %0d, expected mapped %0b", address,
                                   response, read_expected[32]));
        end
        if (data !== read_expected[31:0]) begin
          csw_log::error($sformatf("read 0x%03x: 0x%08x, expected 0x%08x", address, data,
                                   read_expected[31:0]));
        end
      end
      read_expected_valid = 0;
    endtask

    // Random stream phases 0 to 3
    function void stream_phase(int phase);
      gap_max = (phase == 0) ? 0 : phase - 1;
      hold_min = (phase == 3) ? 1 : 0;
      hold_max = (phase == 0) ? 3 : 8;
      valid_delay_max = phase % 2;
      ready_delay_max = phase % 3;
    endfunction

    task stream_check(input bit [11:0] address[$], input bit [31:0] data[$],
                      input bit [3:0] strobe[$], output bit [1:0] response[$]);
      write_stream(address, data, strobe, response);
      if (response.size() != address.size()) begin
        csw_log::error($sformatf("%0d responses to a stream of %0d writes", response.size(),
                                 address.size()));
      end
    endtask

    // A stream with checked reads of its own words and of extra_reads beside it
    task stream_with_reads(input bit [11:0] address[$], input bit [31:0] data[$],
                           input bit [3:0] strobe[$], input bit [11:0] extra_reads[$],
                           output bit [1:0] response[$]);
      bit [11:0] read_words[$];
      bit done;
      read_words = {address, extra_reads};
      done = 0;
      fork
        begin
          stream_check(address, data, strobe, response);
          done = 1;
        end
        while (!done) begin
          bit [31:0] seen;
          bit [1:0] read_response;
          read_expect(read_words[$urandom_range(0, read_words.size() - 1)], seen, read_response);
        end
      join
    endtask

    // HOLD SWEEP
    // Each word is written twice with the first response held for 4 to 12
    // cycles. A read accepted in the hold, after the second write's address
    // and data, must see the first write alone, and a read after the stream
    // the second. The two values differ within the low bits of mask, in
    // which every word given must be writable.
    task hold_sweep(csw_write_counts writes, input bit [11:0] address[$], input bit [31:0] mask);
      gap_max = 0;
      valid_delay_max = 0;
      for (int hold = 4; hold <= 12; hold++) begin
        foreach (address[i]) begin
          bit [31:0] first;
          bit [31:0] second;
          bit [31:0] seen;
          bit [1:0] response;
          bit [1:0] answers[$];
          int addresses_before;
          int performed_before;
          int responses_before;
          first = $urandom() & mask;
          second = first ^ 32'($urandom_range(1, mask));
          addresses_before = writes.address_count;
          performed_before = writes.performed_count;
          responses_before = writes.response_count;
          hold_min = hold;
          hold_max = hold;
          fork
            stream_check('{address[i], address[i]}, '{first, second}, '{4'hF, 4'hF}, answers);
            begin
              while (writes.address_count < addresses_before + 2 ||
                     writes.data_count < addresses_before + 2)
                @(negedge vif.clk);
              read_expect(address[i], seen, response);
            end
          join
          foreach (answers[k]) begin
            if (answers[k] !== RESP_OKAY) begin
              csw_log::error($sformatf("stream write %0d to 0x%03x answered %0d", k, address[i],
                                       answers[k]));
            end
          end
          if (writes.read_address_count != addresses_before + 2 ||
              writes.read_data_count != addresses_before + 2 ||
              writes.read_response_count != responses_before) begin
            csw_log::error($sformatf(
                           "read in a hold of %0d cycles not accepted while both writes waited",
                           hold));
          end
          if (writes.read_performed_count != performed_before + 1) begin
            csw_log::error($sformatf("%0d writes performed before the read, expected 1",
                                     writes.read_performed_count - performed_before));
          end
          if (seen !== first) begin
            csw_log::error($sformatf("0x%03x read 0x%08x in the hold, expected the first write 0x%08x",
                                     address[i], seen, first));
          end
          read_expect(address[i], seen, response);
          if (seen !== second) begin
            csw_log::error($sformatf("0x%03x read 0x%08x after the stream, expected 0x%08x",
                                     address[i], seen, second));
          end
        end
      end
    endtask
  endclass

  // RANDOM STREAMS
  // Two to five writes to one word, or two to six to any words, a third of
  // them to the other list
  function automatic void register_stream(input bit [11:0] rw_regs[$],
                                          input bit [11:0] other_regs[$],
                                          inout bit [11:0] address[$], inout bit [31:0] data[$],
                                          inout bit [3:0] strobe[$]);
    bit [11:0] word;
    if ($urandom_range(0, 1) == 0) begin
      word = rw_regs[$urandom_range(0, rw_regs.size() - 1)];
      repeat ($urandom_range(2, 5)) begin
        address.push_back(word);
        data.push_back($urandom());
        strobe.push_back(4'($urandom()));
      end
    end else begin
      repeat ($urandom_range(2, 6)) begin
        if ($urandom_range(0, 2) == 0) word = other_regs[$urandom_range(0, other_regs.size() - 1)];
        else word = rw_regs[$urandom_range(0, rw_regs.size() - 1)];
        address.push_back(word);
        data.push_back($urandom());
        strobe.push_back(($urandom_range(0, 1) == 0) ? 4'($urandom()) : 4'hF);
      end
    end
  endfunction

  // WRITE MONITOR
  // Follows the write channels of the bus, so that a register unit
  // testbench knows which write its unit performs with any number of writes
  // accepted. Each cycle the testbench calls perform when the unit's write
  // strobe is high, then sample. A write may be performed only with both
  // halves accepted at earlier edges and no response waiting, its bvalid
  // must rise at the edge that performs it, and each response must carry
  // the answer that the testbench expected at that edge.
  class csw_write_monitor extends csw_write_counts;
    bit [11:0] addresses[$];
    bit [35:0] words[$];  // strobe and data
    bit [1:0] responses[$];  // expected, oldest first
    bit performed_now = 0;
    bit response_due = 0;

    function new(virtual csw_axil_if vif);
      super.new(vif);
    endfunction

    function void clear();
      addresses.delete();
      words.delete();
      responses.delete();
      performed_now = 0;
      response_due = 0;
    endfunction

    // The oldest write not yet performed
    function bit peek(output bit [11:0] address, output bit [31:0] data, output bit [3:0] strobe);
      if (addresses.size() == 0 || words.size() == 0) return 0;
      address = addresses[0];
      {strobe, data} = words[0];
      return 1;
    endfunction

    // The write that the unit performs at the coming edge
    function bit perform(output bit [11:0] address, output bit [31:0] data,
                         output bit [3:0] strobe);
      if (!peek(address, data, strobe)) begin
        csw_log::error($sformatf("write performed at %0t without its address and data", $time));
        return 0;
      end
      if (vif.bvalid) begin
        csw_log::error($sformatf("write to 0x%03x performed at %0t while a response waits",
                                 address, $time));
      end
      void'(addresses.pop_front());
      void'(words.pop_front());
      performed_now = 1;
      performed_count++;
      return 1;
    endfunction

    function void expect_response(bit [1:0] response);
      responses.push_back(response);
    endfunction

    // Handshakes of the coming edge
    function void sample();
      if (response_due && !vif.bvalid) begin
        csw_log::error($sformatf("no bvalid at %0t after the edge that performed a write", $time));
      end
      response_due = performed_now;
      performed_now = 0;

      if (vif.awvalid && vif.awready) addresses.push_back(vif.awaddr);
      if (vif.wvalid && vif.wready) words.push_back({vif.wstrb, vif.wdata});

      if (vif.bvalid && vif.bready) begin
        if (responses.size() == 0) begin
          csw_log::error($sformatf("write response at %0t with no write performed", $time));
        end else if (vif.bresp !== responses[0]) begin
          csw_log::error($sformatf("write response %0d at %0t, expected %0d", vif.bresp, $time,
                                   responses[0]));
        end
        if (responses.size() != 0) void'(responses.pop_front());
      end

      count();
    endfunction
  endclass

endpackage
