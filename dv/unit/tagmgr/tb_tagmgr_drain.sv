`timescale 1ns / 1ps

module tb_tagmgr_drain;

  localparam int Slots = 1024;
  localparam int GroupSize = 32;
  localparam int Groups = Slots / GroupSize;
  localparam int Bound = (GroupSize + 2) * Groups;
  localparam int CycleLimit = 200_000;

  typedef enum int {
    Idle,
    Pending,
    Taken
  } state_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [Slots-1:0] pending = '0;
  logic [Slots-1:0] take;
  logic             out_valid;
  logic [     9:0]  out_slot;
  logic             busy;

  ftb_tagmgr_drain #(
      .NumSlots (Slots),
      .GroupSize(GroupSize)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .pending_i  (pending),
      .take_o     (take),
      .out_valid_o(out_valid),
      .out_slot_o (out_slot),
      .busy_o     (busy)
  );

  state_e state     [Slots];
  longint since     [Slots];
  longint cycle = 0;
  longint worst = 0;
  longint outputs = 0;
  longint raised = 0;
  int     errors = 0;

  // stimulus: raise chance per idle slot in parts per million, low slots re-raised at once
  int     raise_ppm = 0;
  int     stream_low = 0;
  int     high_slot = -1;
  longint high_wait = -1;
  bit     raise_high = 1'b0;

  // pending is written by one process and as a whole vector, because under Verilator flags set
  // and cleared bit by bit with non-blocking writes were lost
  logic   [Slots-1:0] pending_next;

  task automatic fail(string msg);
    $error("%0d: %s", cycle, msg);
    errors++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      pending_next = pending;

      // takes and outputs seen this cycle
      for (int s = 0; s < Slots; s++) begin
        if (take[s]) begin
          if (state[s] != Pending || !pending[s]) fail($sformatf("slot %0d taken while not pending", s));
          state[s] = Taken;
          pending_next[s] = 1'b0;
        end
      end
      if (out_valid) begin
        int s;
        longint wait_cycles;
        s = out_slot;
        outputs++;
        if (state[s] != Taken) fail($sformatf("slot %0d out while not taken", s));
        wait_cycles = cycle - since[s];
        if (wait_cycles > worst) worst = wait_cycles;
        if (wait_cycles > Bound) fail($sformatf("slot %0d waited %0d cycles", s, wait_cycles));
        if (s == high_slot) begin
          high_wait = wait_cycles;
          high_slot = -1;
        end
        state[s] = Idle;
      end

      // new flags, at most once per slot until it is out
      for (int s = 0; s < Slots; s++) begin
        if (state[s] == Idle && !(out_valid && out_slot == s)
            && (s < stream_low || (raise_high && s == Slots - 1)
                || ($urandom % 1_000_000) < raise_ppm)) begin
          state[s] = Pending;
          since[s] = cycle + 1;
          pending_next[s] = 1'b1;
          raised++;
          if (s == Slots - 1) raise_high = 1'b0;
        end
      end
      pending <= pending_next;

      if (cycle > CycleLimit) begin
        $error("cycle limit of %0d reached", CycleLimit);
        $finish;
      end
    end
  end

  task automatic settle();
    raise_ppm  = 0;
    stream_low = 0;
    while (raised != outputs) @(posedge clk);
    repeat (4) @(posedge clk);
    if (busy || pending != '0) fail("drain not empty");
  endtask

  initial begin
    longint start;
    longint start_outputs;
    for (int s = 0; s < Slots; s++) state[s] = Idle;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // light random load
    raise_ppm = 300;
    repeat (5000) @(posedge clk);
    settle();
    $display("light load: %0d served, worst wait %0d cycles", outputs, worst);

    // overload: every slot pending most of the time
    worst = 0;
    raise_ppm = 20_000;
    repeat (2000) @(posedge clk);
    start = cycle;
    start_outputs = outputs;
    repeat (10_000) @(posedge clk);
    $display("overload: %0d served in %0d cycles, worst wait %0d cycles, bound %0d",
             outputs - start_outputs, cycle - start, worst, Bound);
    if (outputs - start_outputs != cycle - start) fail("drain below one slot a cycle under load");
    if (worst < Bound / 2) fail("overload did not fill the drain");
    settle();

    // steady stream on the low slots with one flag of the highest slot among them
    stream_low = 64;
    repeat (200) @(posedge clk);
    high_slot  = Slots - 1;
    raise_high = 1'b1;
    wait (!raise_high);
    repeat (Bound + 100) @(posedge clk);
    $display("highest slot served after %0d cycles under a low-slot stream", high_wait);
    if (high_wait < 0) fail("highest slot not served under a low-slot stream");
    settle();

    $display("worst wait %0d cycles, bound %0d", worst, Bound);
    if (errors == 0) $display("PASS tb_tagmgr_drain");
    else $error("FAIL tb_tagmgr_drain: %0d errors", errors);
    $finish;
  end

endmodule
