// =============================================================================
// fu_formal_in_frame_sva.sv
// Frame tracker properties as concurrent assertions
// =============================================================================

module fu_formal_in_frame_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        frame_flush,
    input wire        frame_close,
    input wire        frame_drop,
    input wire        word_valid,
    input wire        word_header,
    input wire        word_last,
    input wire [15:0] word_id,
    input wire        frame_open,
    input wire        frame_pending,
    input wire [15:0] frame_id,
    input wire        frame_start,
    input wire        frame_object,
    input wire        frame_error
);

  // ---------------------------------------------------------------------------
  // Frame model
  // ---------------------------------------------------------------------------
  wire        header = word_valid && word_header;
  wire        object = word_valid && !word_header;

  reg         model_open;
  reg         model_pending;
  reg  [15:0] model_id;

  wire        open_now = model_open && !frame_flush;
  wire        pending_now = model_pending && !frame_flush && !frame_close && !frame_drop;
  wire        object_in_frame = object && open_now;
  wire        last_in_frame = (header || object_in_frame) && word_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_open    <= 1'b0;
      model_pending <= 1'b0;
    end else if (header || object_in_frame) begin
      model_open    <= !word_last;
      model_pending <= word_last;
    end else begin
      model_open    <= open_now;
      model_pending <= pending_now;
    end
  end

  always @(posedge clk) begin
    if (header) begin
      model_id <= word_id;
    end
  end

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  a_header_in_open_frame :
  assert property (@(posedge clk) disable iff (!rst_n) header && open_now |-> frame_error);

  a_header_on_pending_frame :
  assert property (@(posedge clk) disable iff (!rst_n) header && pending_now |-> frame_error);

  a_error_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_error |-> header && (open_now || pending_now));

  a_object_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_object == object_in_frame);

  a_start_on_header :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start == header);

  // ---------------------------------------------------------------------------
  // Pending frame
  // ---------------------------------------------------------------------------
  a_open_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n) frame_open == model_open);

  a_pending_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n) frame_pending == model_pending);

  a_pending_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !frame_pending && !last_in_frame |=> !frame_pending);

  a_close_takes_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_pending && (frame_close || frame_drop || frame_flush) && !last_in_frame
      |=> !frame_pending);

  a_pending_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_open || frame_pending |-> frame_id == model_id);

  a_open_or_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_open && frame_pending));

endmodule

bind fu_in_frame fu_formal_in_frame_sva u_formal_sva (.*);
