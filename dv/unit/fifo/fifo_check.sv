// FIFO check for one depth

module fifo_check #(
    parameter int DEPTH  = 4,
    parameter int CYCLES = 20000
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors
);

  localparam int WIDTH = 16;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  logic                   push;
  logic [      WIDTH-1:0] push_data;
  logic                   full;
  logic                   pop;
  logic [      WIDTH-1:0] head;
  logic                   empty;
  logic [COUNT_WIDTH-1:0] count;

  gw_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (push_data),
      .o_full (full),
      .i_pop  (pop),
      .o_data (head),
      .o_empty(empty),
      .o_count(count)
  );

  logic [WIDTH-1:0] model[$];
  int errors;
  int pushes;
  int pops;
  int full_cycles;
  int empty_cycles;
  int both_cycles;
  int push_percent;
  int pop_percent;

  assign o_errors = errors;

  task automatic fail(input string what);
    errors++;
    if (errors < 10) $error("fifo depth %0d: %s", DEPTH, what);
  endtask

  initial begin
    o_done = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    empty_cycles = 0;
    both_cycles = 0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    wait (i_rst_n === 1'b1);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Change the traffic mix every few hundred cycles
      if (cycle % 300 == 0) begin
        case ($urandom_range(
            3
        ))
          0: begin
            push_percent = 90;
            pop_percent  = 30;
          end
          1: begin
            push_percent = 30;
            pop_percent  = 90;
          end
          2: begin
            push_percent = 100;
            pop_percent  = 100;
          end
          default: begin
            push_percent = 50;
            pop_percent  = 50;
          end
        endcase
      end

      // Drive inputs away from the clock edge
      @(negedge i_clk);
      if (int'(count) != model.size()) fail($sformatf("count %0d, model %0d", count, model.size()));
      if (full !== (model.size() == DEPTH)) fail($sformatf("full %b at %0d", full, model.size()));
      if (empty !== (model.size() == 0)) fail($sformatf("empty %b at %0d", empty, model.size()));
      if (model.size() != 0 && head !== model[0]) begin
        fail($sformatf("head %h, model %h", head, model[0]));
      end

      push = !full && ($urandom_range(99) < push_percent);
      pop = !empty && ($urandom_range(99) < pop_percent);
      push_data = WIDTH'($urandom());
      full_cycles += int'(full);
      empty_cycles += int'(empty);
      both_cycles += int'(push && pop);

      @(posedge i_clk);
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(push_data);
        pushes++;
      end
    end

    @(negedge i_clk);
    push = 1'b0;
    pop  = 1'b0;
    $display(
        "fifo depth %0d: %0d pushes, %0d pops, %0d full, %0d empty, %0d push with pop, %0d errors",
        DEPTH, pushes, pops, full_cycles, empty_cycles, both_cycles, errors);
    // A single entry is never pushed while it is popped, because a push when
    // full is illegal.
    if (full_cycles == 0 || empty_cycles == 0 || (DEPTH > 1 && both_cycles == 0)) begin
      fail("a corner was never reached");
    end
    o_done = 1'b1;
  end

endmodule
