// Testbench classes and shared state

package zr_tb_pkg;

  int unsigned errors = 0;
  int unsigned max_errors = 20;

  // Record a failure and stop once too many have piled up
  function automatic void fail(string msg);
    errors++;
    $display("ERROR: %s", msg);
    if (errors >= max_errors) begin
      $display("TEST FAIL: %0d errors, stopping", errors);
      $finish;
    end
  endfunction

  // APB4 host with random idle gaps, back-to-back transfers and reset abort
  class zr_apb_host;
    virtual zr_apb_if vif;
    int unsigned gap_max;
    int unsigned wait_limit;
    int unsigned transfers;
    int unsigned wait_states;
    int unsigned back_to_back;
    int unsigned aborted;
    bit last_was_b2b;

    function new(virtual zr_apb_if vif);
      this.vif = vif;
      gap_max = 2;
      wait_limit = 256;
      transfers = 0;
      wait_states = 0;
      back_to_back = 0;
      aborted = 0;
    endfunction

    // Drive the bus idle, from just after a rising edge
    task automatic idle();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pstrb <= 4'h0;
    endtask

    // Run one transfer. Call just after a rising edge; returns just after the
    // completing edge with the bus idle unless another transfer follows at
    // once. ok is 0 when reset cut the transfer short.
    task automatic xfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                        input bit [3:0] strb, input int gap, output bit [31:0] rdata,
                        output bit err, output bit ok);
      int unsigned waits;
      int unsigned idle_cycles;

      // pick the idle gap ahead of the setup phase
      idle_cycles = (gap >= 0) ? gap : ((gap_max == 0) ? 0 : $urandom_range(gap_max, 0));
      if (idle_cycles == 0 && transfers != 0) back_to_back++;
      repeat (idle_cycles) @(posedge vif.clk);

      // setup phase
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : $urandom;
      vif.pstrb <= write ? strb : 4'h0;
      vif.pprot <= 3'($urandom);
      @(posedge vif.clk);

      // access phase, wait for ready
      vif.penable <= 1'b1;
      waits = 0;
      ok = 1'b1;
      rdata = '0;
      err = 1'b0;
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          ok = 1'b0;
          aborted++;
          vif.psel <= 1'b0;
          vif.penable <= 1'b0;
          @(posedge vif.clk);
          return;
        end
        if (vif.pready) begin
          rdata = vif.prdata;
          err   = vif.pslverr;
          break;
        end
        waits++;
        wait_states++;
        if (waits > wait_limit) begin
          fail($sformatf("apb: no PREADY after %0d cycles at 0x%03h", waits, addr));
          ok = 1'b0;
          break;
        end
        @(posedge vif.clk);
      end
      @(posedge vif.clk);
      transfers++;
      idle();
    endtask

    // Write with an expected PSLVERR
    task automatic write(input bit [11:0] addr, input bit [31:0] data, input bit exp_err = 1'b0,
                         input bit [3:0] strb = 4'hf, input int gap = -1);
      bit [31:0] rdata;
      bit err;
      bit ok;
      xfer(1'b1, addr, data, strb, gap, rdata, err, ok);
      if (ok && err != exp_err)
        fail($sformatf(
             "apb: write 0x%08h to 0x%03h gave PSLVERR %0d, expected %0d", data, addr, err, exp_err
             ));
    endtask

    // Read with an expected PSLVERR
    task automatic read(input bit [11:0] addr, output bit [31:0] data, input bit exp_err = 1'b0,
                        input int gap = -1);
      bit err;
      bit ok;
      xfer(1'b0, addr, 32'h0, 4'h0, gap, data, err, ok);
      if (ok && err != exp_err)
        fail($sformatf("apb: read of 0x%03h gave PSLVERR %0d, expected %0d", addr, err, exp_err));
    endtask

    // Read and compare under a mask
    task automatic check(input bit [11:0] addr, input bit [31:0] exp, input bit [31:0] mask,
                         input string what);
      bit [31:0] data;
      read(addr, data);
      if ((data & mask) != (exp & mask))
        fail($sformatf(
             "apb: %s at 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)",
             what,
             addr,
             data,
             exp,
             mask
             ));
    endtask
  endclass

  // Clock synthesizer: quantized phase steps after a loop delay
  class zr_syn_model;
    int unsigned delay;
    int unsigned step_bits;
    int unsigned word;
    longint phase;
    longint strobes;
    longint applied_steps;
    longint due_cycle[$];
    int unsigned due_word[$];

    function new(int unsigned delay = 8, int unsigned step_bits = 8);
      this.delay = delay;
      this.step_bits = step_bits;
      reset();
    endfunction

    // Return to phase word 0
    function void reset();
      word = 0;
      phase = 0;
      strobes = 0;
      applied_steps = 0;
      due_cycle.delete();
      due_word.delete();
    endfunction

    // Take the port after rising edge cycle and apply every word whose delay
    // has run out by the next edge
    function void clock(longint cycle, bit stb, bit [7:0] port_word);
      int unsigned quantized;
      int step;
      if (stb) begin
        quantized = 32'(port_word) & ~((32'd1 << (8 - step_bits)) - 1);
        due_cycle.push_back(cycle + longint'(delay));
        due_word.push_back(quantized);
        strobes++;
      end
      while (due_cycle.size() != 0 && due_cycle[0] <= cycle) begin
        void'(due_cycle.pop_front());
        quantized = due_word.pop_front();

        // move the clock by the shortest step, so the phase keeps whole turns
        step = int'(quantized) - int'(word);
        if (step > 127) step -= 256;
        if (step < -128) step += 256;
        phase += longint'(step);
        word = quantized;
        if (step != 0) applied_steps++;
      end
    endfunction
  endclass

endpackage
