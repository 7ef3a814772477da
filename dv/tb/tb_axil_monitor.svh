// Answer time of every access at one register port, taken from its pins
class tb_axil_monitor;
  typedef struct {
    bit write;
    bit [19:0] addr;
    bit [31:0] data;
    longint accepted;
    realtime accepted_time;
    int cycles;
    bit answered;
    bit ready_held;
  } access_t;

  virtual tb_axil_if vif;
  bit running;
  bit stopped;
  access_t accesses[$];

  function new(virtual tb_axil_if axil_vif);
    vif = axil_vif;
  endfunction

  // Pins are sampled just after the falling edge, where the firmware model has driven them
  // and the engine has not yet sampled them, so each sample is what the next rising edge
  // takes. An address and its response are counted in those rising edges, and a write's
  // data word goes with the address it arrives with or after.
  task watch();
    access_t writes[$];
    access_t reads[$];
    bit [31:0] data_words[$];
    longint edge_count = 0;
    running = 1;
    stopped = 0;
    while (running) begin
      @(negedge vif.clk);
      #1;
      edge_count++;

      // Responses before addresses, so an access is never answered in its own cycle
      if (vif.bvalid && vif.bready && writes.size() > 0) begin
        access_t done = writes.pop_front();
        done.cycles = int'(edge_count - done.accepted);
        done.answered = 1'b1;
        if (data_words.size() > 0) begin
          done.data = data_words.pop_front();
        end
        accesses.push_back(done);
      end
      if (vif.rvalid && vif.rready && reads.size() > 0) begin
        access_t done = reads.pop_front();
        done.cycles = int'(edge_count - done.accepted);
        done.answered = 1'b1;
        done.data = vif.rdata;
        accesses.push_back(done);
      end

      // The bound holds only while the master takes responses at once
      foreach (writes[i]) begin
        writes[i].ready_held &= vif.bready;
      end
      foreach (reads[i]) begin
        reads[i].ready_held &= vif.rready;
      end

      if (vif.wvalid && vif.wready) begin
        data_words.push_back(vif.wdata);
      end
      if (vif.awvalid && vif.awready) begin
        access_t started = '{write: 1'b1, addr: vif.awaddr, data: 32'h0, accepted: edge_count, accepted_time: $realtime,
                             cycles: 0, answered: 1'b0, ready_held: 1'b1};
        writes.push_back(started);
      end
      if (vif.arvalid && vif.arready) begin
        access_t started = '{write: 1'b0, addr: vif.araddr, data: 32'h0, accepted: edge_count, accepted_time: $realtime,
                             cycles: 0, answered: 1'b0, ready_held: 1'b1};
        reads.push_back(started);
      end
    end

    // Accesses still waiting when the watch ends, with the cycles they have waited
    foreach (writes[i]) begin
      writes[i].cycles = int'(edge_count - writes[i].accepted);
      accesses.push_back(writes[i]);
    end
    foreach (reads[i]) begin
      reads[i].cycles = int'(edge_count - reads[i].accepted);
      accesses.push_back(reads[i]);
    end
    stopped = 1;
  endtask

  task stop();
    running = 0;
    wait (stopped);
  endtask
endclass
