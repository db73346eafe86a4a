// =============================================================================
// fu_gate_cell_check.v
// Sequential cell trace for the gate-run model check
// =============================================================================
//
// Built once in Icarus with the platform's sequential cell file and once
// with fu_gate_cells.v in the gate run's simulator. The two traces must agree
// wherever the platform model is known. Each cell is a chain of three, so a
// stage's data changes at the clock edge that it samples on, as between two
// flip-flops of the netlist. The chain input changes between clock edges, and
// the asynchronous inputs also change inside a clock phase.
`timescale 1ns / 10ps

module fu_gate_cell_check;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  localparam STEPS = 20000;
  localparam CELLS = 16;
  localparam STAGES = 3;

  reg                        clock;
  reg                        data;
  reg                        reset_n;
  reg                        set_n;
  reg     [            31:0] random_state;
  wire    [CELLS*STAGES-1:0] cell_out;
  integer                    step;

  // Thirty-two bit Galois shift register, the same in both simulators
  task automatic advance;
    begin
      random_state = {1'b0, random_state[31:1]} ^ (random_state[0] ? 32'h80200003 : 32'd0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cells
  // ---------------------------------------------------------------------------
  `define FU_CELL(index, name, out) \
  name u_``name``_0 ( \
      .out(cell_out[STAGES*index]), \
      .D  (data), \
      .CLK(clock) \
  ); \
  name u_``name``_1 ( \
      .out(cell_out[STAGES*index+1]), \
      .D  (cell_out[STAGES*index]), \
      .CLK(clock) \
  ); \
  name u_``name``_2 ( \
      .out(cell_out[STAGES*index+2]), \
      .D  (cell_out[STAGES*index+1]), \
      .CLK(clock) \
  );

  `define FU_SET_RESET_CELL(index, set) \
  DFFASRHQNx1_ASAP7_75t_R u_set_reset_``index``_0 ( \
      .QN    (cell_out[STAGES*index]), \
      .D     (data), \
      .RESETN(reset_n), \
      .SETN  (set), \
      .CLK   (clock) \
  ); \
  DFFASRHQNx1_ASAP7_75t_R u_set_reset_``index``_1 ( \
      .QN    (cell_out[STAGES*index+1]), \
      .D     (cell_out[STAGES*index]), \
      .RESETN(reset_n), \
      .SETN  (set), \
      .CLK   (clock) \
  ); \
  DFFASRHQNx1_ASAP7_75t_R u_set_reset_``index``_2 ( \
      .QN    (cell_out[STAGES*index+2]), \
      .D     (cell_out[STAGES*index+1]), \
      .RESETN(reset_n), \
      .SETN  (set), \
      .CLK   (clock) \
  );

  `FU_CELL(0, DFFHQNx1_ASAP7_75t_R, QN)
  `FU_CELL(1, DFFHQNx2_ASAP7_75t_R, QN)
  `FU_CELL(2, DFFHQNx3_ASAP7_75t_R, QN)
  `FU_CELL(3, DFFHQx4_ASAP7_75t_R, Q)
  `FU_CELL(4, DFFLQNx1_ASAP7_75t_R, QN)
  `FU_CELL(5, DFFLQNx2_ASAP7_75t_R, QN)
  `FU_CELL(6, DFFLQNx3_ASAP7_75t_R, QN)
  `FU_CELL(7, DFFLQx4_ASAP7_75t_R, Q)
  `FU_CELL(8, DHLx1_ASAP7_75t_R, Q)
  `FU_CELL(9, DHLx2_ASAP7_75t_R, Q)
  `FU_CELL(10, DHLx3_ASAP7_75t_R, Q)
  `FU_CELL(11, DLLx1_ASAP7_75t_R, Q)
  `FU_CELL(12, DLLx2_ASAP7_75t_R, Q)
  `FU_CELL(13, DLLx3_ASAP7_75t_R, Q)

  // Second chain with the set input tied high, as the netlist uses the cell
  `FU_SET_RESET_CELL(14, set_n)
  `FU_SET_RESET_CELL(15, 1'b1)

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    random_state = 32'h1234_5678;
    clock        = 1'b0;
    data         = 1'b0;
    reset_n      = 1'b1;
    set_n        = 1'b1;
    #0.1 reset_n = 1'b0;
    for (step = 0; step < STEPS; step = step + 1) begin
      #0.2 advance;
      data = random_state[0];
      if (random_state[3:1] == 3'd0) reset_n = ~reset_n;
      #0.2 if (random_state[7:4] == 4'd0) set_n = ~set_n;
      #0.2 $display("trace %0d %b", 2 * step, cell_out);
      #0.2 clock = ~clock;
      #0.2 $display("trace %0d %b", 2 * step + 1, cell_out);
    end
    $display("trace end %0d", 2 * STEPS);
    $finish;
  end

endmodule
