// =============================================================================
// fu_sort_fetch.v
// Read-ahead key stream from one bank of a key store
// =============================================================================

module fu_sort_fetch #(
    parameter KEY_WIDTH      = 23,
    parameter LIST_SIZE      = 32,
    parameter ENTRY_WIDTH    = 5,
    parameter BANK_WIDTH     = 2,
    parameter POSITION_WIDTH = ENTRY_WIDTH + 2
) (
    input wire clk,
    input wire rst_n,

    input  wire                  fetch_start,
    input  wire                  fetch_stop,
    input  wire [BANK_WIDTH-1:0] fetch_bank,
    input  wire                  fetch_pop,
    output wire [ KEY_WIDTH-1:0] fetch_head,
    output wire                  fetch_running,

    output wire                              fetch_read_enable,
    output wire [BANK_WIDTH+ENTRY_WIDTH-1:0] fetch_read_address,
    input  wire [             KEY_WIDTH-1:0] fetch_read_data
);

  localparam [1:0] PHASE_IDLE = 2'd0;
  localparam [1:0] PHASE_HEAD = 2'd1;
  localparam [1:0] PHASE_NEXT = 2'd2;
  localparam [1:0] PHASE_RUN = 2'd3;

  function [POSITION_WIDTH-1:0] position_count;
    /* verilator lint_off UNUSEDSIGNAL */
    input integer value;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      position_count = value[POSITION_WIDTH-1:0];
    end
  endfunction

  localparam [POSITION_WIDTH-1:0] LIST_END = position_count(LIST_SIZE);

  // ---------------------------------------------------------------------------
  // Stream state
  // ---------------------------------------------------------------------------
  // The read port always holds the entry two places behind the head, so a pop
  // moves next to head and the read data to next in one cycle.
  reg  [               1:0] phase_q;
  reg  [    BANK_WIDTH-1:0] bank_q;
  reg  [POSITION_WIDTH-1:0] position_q;
  reg  [POSITION_WIDTH-1:0] read_position_q;
  reg  [     KEY_WIDTH-1:0] head_q;
  reg  [     KEY_WIDTH-1:0] next_q;

  wire                      pop = fetch_pop & (phase_q == PHASE_RUN);
  wire [POSITION_WIDTH-1:0] position_ahead2 = position_q + {{(POSITION_WIDTH - 2) {1'b0}}, 2'd2};
  wire [POSITION_WIDTH-1:0] position_ahead3 = position_q + {{(POSITION_WIDTH - 2) {1'b0}}, 2'd3};
  reg  [POSITION_WIDTH-1:0] read_position;

  always @(*) begin
    case (phase_q)
      PHASE_IDLE: read_position = {POSITION_WIDTH{1'b0}};
      PHASE_HEAD: read_position = {{(POSITION_WIDTH - 1) {1'b0}}, 1'b1};
      PHASE_NEXT: read_position = {{(POSITION_WIDTH - 2) {1'b0}}, 2'd2};
      default:    read_position = pop ? position_ahead3 : position_ahead2;
    endcase
  end

  wire active = fetch_start | (phase_q != PHASE_IDLE);
  wire [BANK_WIDTH-1:0] read_bank = fetch_start ? fetch_bank : bank_q;
  wire [KEY_WIDTH-1:0] read_key = (read_position_q < LIST_END) ? fetch_read_data
                                                              : {KEY_WIDTH{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q      <= {POSITION_WIDTH{1'b0}};
      read_position_q <= {POSITION_WIDTH{1'b0}};
    end else begin
      if (active) begin
        read_position_q <= read_position;
      end
      if (fetch_start) begin
        position_q <= {POSITION_WIDTH{1'b0}};
      end else if (pop) begin
        position_q <= position_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
    end else if (fetch_stop) begin
      phase_q <= PHASE_IDLE;
    end else if (fetch_start) begin
      phase_q <= PHASE_HEAD;
    end else if (phase_q == PHASE_HEAD) begin
      phase_q <= PHASE_NEXT;
    end else if (phase_q == PHASE_NEXT) begin
      phase_q <= PHASE_RUN;
    end
  end

  always @(posedge clk) begin
    if (fetch_start) begin
      bank_q <= fetch_bank;
    end
    if (phase_q == PHASE_HEAD) begin
      head_q <= read_key;
    end else if (pop) begin
      head_q <= next_q;
    end
    if ((phase_q == PHASE_NEXT) | pop) begin
      next_q <= read_key;
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  // Entries past the list end are never read, so the other banks stay free
  // for their writers; they stream as zero keys.
  assign fetch_read_enable  = active & ~fetch_stop & (read_position < LIST_END);
  assign fetch_read_address = {read_bank, read_position[ENTRY_WIDTH-1:0]};
  assign fetch_head         = head_q;
  assign fetch_running      = (phase_q == PHASE_RUN);

endmodule
