// =============================================================================
// fu_formal_in_frame.sv
// Formal harness for the link frame tracker
// =============================================================================

module fu_formal_in_frame (
    input wire        clk,
    input wire        rst_n,
    input wire        frame_flush,
    input wire        frame_close,
    input wire        frame_drop,
    input wire        word_valid,
    input wire        word_header,
    input wire        word_last,
    input wire [15:0] word_id
);

  wire        frame_pending;
  wire [15:0] frame_id;
  wire        frame_start;
  wire        frame_object;
  wire        frame_error;

  fu_in_frame u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_flush  (frame_flush),
      .frame_close  (frame_close),
      .frame_drop   (frame_drop),
      .word_valid   (word_valid),
      .word_header  (word_header),
      .word_last    (word_last),
      .word_id      (word_id),
      .frame_pending(frame_pending),
      .frame_id     (frame_id),
      .frame_start  (frame_start),
      .frame_object (frame_object),
      .frame_error  (frame_error)
  );

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Frame model from the link framing rules
  // ---------------------------------------------------------------------------
  wire        header = word_valid & word_header;
  wire        object = word_valid & ~word_header;

  reg         model_open;
  reg         model_pending;
  reg  [15:0] model_id;
  reg         last_in_frame_q;
  reg         close_taken_q;

  wire        open_now = model_open & ~frame_flush;
  wire        pending_now = model_pending & ~frame_flush & ~frame_close & ~frame_drop;
  wire        object_in_frame = object & open_now;
  wire        last_in_frame = (header | object_in_frame) & word_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_open      <= 1'b0;
      model_pending   <= 1'b0;
      last_in_frame_q <= 1'b0;
      close_taken_q   <= 1'b0;
    end else begin
      last_in_frame_q <= last_in_frame;
      close_taken_q   <= model_pending & (frame_close | frame_drop | frame_flush) & ~last_in_frame;
      if (header | object_in_frame) begin
        model_open    <= ~word_last;
        model_pending <= word_last;
      end else begin
        model_open    <= open_now;
        model_pending <= pending_now;
      end
    end
  end

  always @(posedge clk) begin
    if (header) begin
      model_id <= word_id;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_header_in_open_frame :
  assert property (@(posedge clk) !rst_n || !(header && open_now) || frame_error);

  a_header_on_pending_frame :
  assert property (@(posedge clk) !rst_n || !(header && pending_now) || frame_error);

  a_error_has_cause :
  assert property (@(posedge clk) !rst_n || !frame_error || (header && (open_now || pending_now)));

  a_object_inside_frame :
  assert property (@(posedge clk) !rst_n || frame_object == object_in_frame);

  a_start_on_header :
  assert property (@(posedge clk) !rst_n || frame_start == header);

  a_open_matches_model :
  assert property (@(posedge clk) !rst_n || u_frame.frame_open == model_open);

  a_pending_matches_model :
  assert property (@(posedge clk) !rst_n || frame_pending == model_pending);

  a_pending_after_last :
  assert property (@(posedge clk) !rst_n || !frame_pending || last_in_frame_q || $past(
      frame_pending
  ));

  a_close_takes_pending :
  assert property (@(posedge clk) !rst_n || !close_taken_q || !frame_pending);

  a_pending_id :
  assert property (@(posedge clk) !rst_n || !(model_open || frame_pending) || frame_id == model_id);

  a_open_or_pending :
  assert property (@(posedge clk) !rst_n || !(model_open && frame_pending));

endmodule
