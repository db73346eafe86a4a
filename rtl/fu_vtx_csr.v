// =============================================================================
// fu_vtx_csr.v
// Vertex finder APB registers and staged configuration
// =============================================================================
`include "fu_vtx_defaults.vh"

module fu_vtx_csr #(
    parameter TRACK_LINKS  = `FU_VTX_TRACK_LINKS,
    parameter LINK_TRACKS  = `FU_VTX_LINK_TRACKS,
    parameter OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS
) (
    clk,
    rst_n,
    apb_paddr,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    in_fill_bank,
    in_accept,
    in_error_capacity,
    in_error_range,
    in_error_framing,
    in_discard,
    out_event_done,
    out_event_id,
    out_event_flags,
    out_event_vertex,
    out_event_sum0,
    out_event_sum1,
    csr_enable,
    csr_enable_set,
    csr_quality_min,
    csr_pt_min,
    csr_pt_cap,
    csr_window,
    csr_vertex_min_sum,
    csr_output_mode
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  `include "fu_vtx_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DATA_WIDTH = 32;
  localparam STROBE_WIDTH = DATA_WIDTH / 8;
  localparam COUNTER_WIDTH = 32;
  localparam FLIGHT_WIDTH = 2;
  localparam ENABLE_HISTORY = 3;
  localparam MODE_BUS_WIDTH = OUTPUT_LINKS * VTX_MODE_WIDTH;
  localparam MODE_PAD_WIDTH = DATA_WIDTH + 1 - MODE_BUS_WIDTH;
  localparam ID_FIELD_WIDTH = 8;

  // Configuration fields, packed in the order of the register map
  localparam CONFIG_QUALITY_LSB = 0;
  localparam CONFIG_PT_MIN_LSB = CONFIG_QUALITY_LSB + VTX_QUALITY_WIDTH;
  localparam CONFIG_PT_CAP_LSB = CONFIG_PT_MIN_LSB + VTX_PT_WIDTH;
  localparam CONFIG_WINDOW_LSB = CONFIG_PT_CAP_LSB + VTX_PT_WIDTH;
  localparam CONFIG_MIN_SUM_LSB = CONFIG_WINDOW_LSB + VTX_WINDOW_WIDTH;
  localparam CONFIG_MODE_LSB = CONFIG_MIN_SUM_LSB + VTX_SUM_WIDTH;
  localparam CONFIG_WIDTH = CONFIG_MODE_LSB + MODE_BUS_WIDTH;

  localparam [CONFIG_WIDTH-1:0] CONFIG_RESET = {
    {MODE_BUS_WIDTH{1'b0}},
    VTX_RESET_VERTEX_MIN_SUM,
    VTX_RESET_WINDOW,
    VTX_RESET_PT_CAP,
    {VTX_PT_WIDTH{1'b0}},
    {VTX_QUALITY_WIDTH{1'b0}}
  };

  localparam [VTX_WINDOW_WIDTH-1:0] WINDOW_MAXIMUM = VTX_WINDOW_MAXIMUM;
  localparam [DATA_WIDTH-1:0] CONFIG_ID = {
    {DATA_WIDTH - 3 * ID_FIELD_WIDTH{1'b0}},
    OUTPUT_LINKS[ID_FIELD_WIDTH-1:0],
    LINK_TRACKS[ID_FIELD_WIDTH-1:0],
    TRACK_LINKS[ID_FIELD_WIDTH-1:0]
  };

  input wire clk;
  input wire rst_n;
  input wire [VTX_APB_ADDRESS_WIDTH-1:0] apb_paddr;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [DATA_WIDTH-1:0] apb_pwdata;
  input wire [STROBE_WIDTH-1:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output reg [DATA_WIDTH-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq;
  input wire in_fill_bank;
  input wire in_accept;
  input wire in_error_capacity;
  input wire in_error_range;
  input wire in_error_framing;
  input wire in_discard;
  input wire out_event_done;
  input wire [VTX_EVENT_ID_WIDTH-1:0] out_event_id;
  input wire [VTX_FLAG_WIDTH-1:0] out_event_flags;
  input wire [VTX_OUT_VERTEX_WIDTH-1:0] out_event_vertex;
  input wire [VTX_SUM_WIDTH-1:0] out_event_sum0;
  input wire [VTX_SUM_WIDTH-1:0] out_event_sum1;
  output reg csr_enable;
  output reg csr_enable_set;
  output wire [VTX_QUALITY_WIDTH-1:0] csr_quality_min;
  output wire [VTX_PT_WIDTH-1:0] csr_pt_min;
  output wire [VTX_PT_WIDTH-1:0] csr_pt_cap;
  output wire [VTX_WINDOW_WIDTH-1:0] csr_window;
  output wire [VTX_SUM_WIDTH-1:0] csr_vertex_min_sum;
  output wire [MODE_BUS_WIDTH-1:0] csr_output_mode;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  wire hit_control = (apb_paddr == VTX_ADDR_CONTROL);
  wire hit_status = (apb_paddr == VTX_ADDR_STATUS);
  wire hit_sticky = (apb_paddr == VTX_ADDR_STICKY);
  wire hit_irq_enable = (apb_paddr == VTX_ADDR_IRQ_ENABLE);
  wire hit_event_count = (apb_paddr == VTX_ADDR_EVENT_COUNT);
  wire hit_discard_count = (apb_paddr == VTX_ADDR_DISCARD_COUNT);
  wire hit_config_id = (apb_paddr == VTX_ADDR_CONFIG_ID);
  wire hit_last_event = (apb_paddr == VTX_ADDR_LAST_EVENT);
  wire hit_last_vertex = (apb_paddr == VTX_ADDR_LAST_VERTEX);
  wire hit_last_sum0 = (apb_paddr == VTX_ADDR_LAST_SUM0);
  wire hit_last_sum1 = (apb_paddr == VTX_ADDR_LAST_SUM1);
  wire hit_select = (apb_paddr == VTX_ADDR_TRACK_SELECT);
  wire hit_pt_cap = (apb_paddr == VTX_ADDR_PT_CAP);
  wire hit_window = (apb_paddr == VTX_ADDR_WINDOW);
  wire hit_min_sum = (apb_paddr == VTX_ADDR_VERTEX_MIN_SUM);
  wire hit_mode = (apb_paddr == VTX_ADDR_OUTPUT_MODE);
  wire hit_active_select = (apb_paddr == VTX_ADDR_TRACK_SELECT + VTX_ACTIVE_OFFSET);
  wire hit_active_pt_cap = (apb_paddr == VTX_ADDR_PT_CAP + VTX_ACTIVE_OFFSET);
  wire hit_active_window = (apb_paddr == VTX_ADDR_WINDOW + VTX_ACTIVE_OFFSET);
  wire hit_active_min_sum = (apb_paddr == VTX_ADDR_VERTEX_MIN_SUM + VTX_ACTIVE_OFFSET);
  wire hit_active_mode = (apb_paddr == VTX_ADDR_OUTPUT_MODE + VTX_ACTIVE_OFFSET);

  wire hit_staging = hit_select | hit_pt_cap | hit_window | hit_min_sum | hit_mode;
  wire mapped = hit_control | hit_status | hit_sticky | hit_irq_enable | hit_event_count
              | hit_discard_count | hit_config_id | hit_last_event | hit_last_vertex
              | hit_last_sum0 | hit_last_sum1 | hit_staging | hit_active_select
              | hit_active_pt_cap | hit_active_window | hit_active_min_sum | hit_active_mode;

  // ---------------------------------------------------------------------------
  // Transfer timing
  // ---------------------------------------------------------------------------
  // A transfer is decided in its first access cycle, where a write takes
  // effect and read data are captured, and completes from flops one cycle
  // later.
  reg response_ready;
  reg response_error;
  reg commit_pending;

  wire sample = apb_psel & apb_penable & ~response_ready;
  wire [DATA_WIDTH-1:0] strobe_mask = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  wire [VTX_WINDOW_WIDTH-1:0] window_value = apb_pwdata[VTX_WINDOW_WIDTH-1:0];
  wire window_bad = apb_pstrb[0] & ((window_value == {VTX_WINDOW_WIDTH{1'b0}})
                                  | (window_value > WINDOW_MAXIMUM));
  wire write_refused = (hit_staging & commit_pending) | (hit_window & window_bad);
  wire refused = ~mapped | (apb_pwrite & write_refused);

  assign apb_pready  = response_ready;
  assign apb_pslverr = response_error;

  wire write_accept = sample & apb_pwrite & ~refused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_ready <= 1'b0;
      response_error <= 1'b0;
    end else begin
      response_ready <= sample;
      response_error <= sample & refused;
    end
  end

  // ---------------------------------------------------------------------------
  // Control and commit
  // ---------------------------------------------------------------------------
  reg [ENABLE_HISTORY-1:0] enable_history;
  reg [FLIGHT_WIDTH-1:0] flight_count;

  wire write_control = write_accept & hit_control & apb_pstrb[0];
  wire commit_request = write_control & apb_pwdata[VTX_CONTROL_COMMIT_BIT];
  wire empty = (flight_count == {FLIGHT_WIDTH{1'b0}});
  wire idle = ~csr_enable & ~(|enable_history) & empty;
  wire commit_apply = commit_pending & (in_accept | idle);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_enable     <= 1'b0;
      csr_enable_set <= 1'b0;
      enable_history <= {ENABLE_HISTORY{1'b0}};
      commit_pending <= 1'b0;
      flight_count   <= {FLIGHT_WIDTH{1'b0}};
    end else begin
      if (write_control) begin
        csr_enable <= apb_pwdata[VTX_CONTROL_ENABLE_BIT];
      end
      csr_enable_set <= write_control & apb_pwdata[VTX_CONTROL_ENABLE_BIT] & ~csr_enable;
      enable_history <= {enable_history[ENABLE_HISTORY-2:0], csr_enable};
      // A COMMIT written while one is pending adds nothing.
      commit_pending <= ~commit_apply & (commit_pending | commit_request);
      flight_count <= flight_count + {{FLIGHT_WIDTH - 1{1'b0}}, in_accept}
                                   - {{FLIGHT_WIDTH - 1{1'b0}}, out_event_done};
    end
  end

  // ---------------------------------------------------------------------------
  // Staging and active copies
  // ---------------------------------------------------------------------------
  reg [CONFIG_WIDTH-1:0] staging;
  reg [CONFIG_WIDTH-1:0] active;

  function [DATA_WIDTH-1:0] merge_write;
    input [DATA_WIDTH-1:0] old_value;
    begin
      merge_write = (old_value & ~strobe_mask) | (apb_pwdata & strobe_mask);
    end
  endfunction

  wire [DATA_WIDTH-1:0] staging_select = {
    staging[CONFIG_PT_MIN_LSB+:VTX_PT_WIDTH],
    {VTX_SELECT_PT_MIN_LSB - VTX_QUALITY_WIDTH{1'b0}},
    staging[CONFIG_QUALITY_LSB+:VTX_QUALITY_WIDTH]
  };
  wire [DATA_WIDTH-1:0] staging_pt_cap = {
    {DATA_WIDTH - VTX_PT_WIDTH{1'b0}}, staging[CONFIG_PT_CAP_LSB+:VTX_PT_WIDTH]
  };
  wire [DATA_WIDTH-1:0] staging_window = {
    {DATA_WIDTH - VTX_WINDOW_WIDTH{1'b0}}, staging[CONFIG_WINDOW_LSB+:VTX_WINDOW_WIDTH]
  };
  wire [DATA_WIDTH-1:0] staging_min_sum = {
    {DATA_WIDTH - VTX_SUM_WIDTH{1'b0}}, staging[CONFIG_MIN_SUM_LSB+:VTX_SUM_WIDTH]
  };
  // Padded by one bit, so the pad is never empty with 16 output links
  wire [DATA_WIDTH:0] staging_mode_padded = {
    {MODE_PAD_WIDTH{1'b0}}, staging[CONFIG_MODE_LSB+:MODE_BUS_WIDTH]
  };
  wire [DATA_WIDTH-1:0] staging_mode = staging_mode_padded[DATA_WIDTH-1:0];

  wire [DATA_WIDTH-1:0] select_written = merge_write(staging_select);
  wire [DATA_WIDTH-1:0] pt_cap_written = merge_write(staging_pt_cap);
  wire [DATA_WIDTH-1:0] window_written = merge_write(staging_window);
  wire [DATA_WIDTH-1:0] min_sum_written = merge_write(staging_min_sum);
  wire [DATA_WIDTH:0] mode_written = {1'b0, merge_write(staging_mode)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging <= CONFIG_RESET;
    end else if (write_accept) begin
      if (hit_select) begin
        staging[CONFIG_QUALITY_LSB+:VTX_QUALITY_WIDTH] <=
            select_written[VTX_SELECT_QUALITY_LSB+:VTX_QUALITY_WIDTH];
        staging[CONFIG_PT_MIN_LSB+:VTX_PT_WIDTH] <=
            select_written[VTX_SELECT_PT_MIN_LSB+:VTX_PT_WIDTH];
      end
      if (hit_pt_cap) begin
        staging[CONFIG_PT_CAP_LSB+:VTX_PT_WIDTH] <= pt_cap_written[VTX_PT_WIDTH-1:0];
      end
      if (hit_window) begin
        staging[CONFIG_WINDOW_LSB+:VTX_WINDOW_WIDTH] <= window_written[VTX_WINDOW_WIDTH-1:0];
      end
      if (hit_min_sum) begin
        staging[CONFIG_MIN_SUM_LSB+:VTX_SUM_WIDTH] <= min_sum_written[VTX_SUM_WIDTH-1:0];
      end
      if (hit_mode) begin
        staging[CONFIG_MODE_LSB+:MODE_BUS_WIDTH] <= mode_written[MODE_BUS_WIDTH-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= CONFIG_RESET;
    end else if (commit_apply) begin
      active <= staging;
    end
  end

  assign csr_quality_min    = active[CONFIG_QUALITY_LSB+:VTX_QUALITY_WIDTH];
  assign csr_pt_min         = active[CONFIG_PT_MIN_LSB+:VTX_PT_WIDTH];
  assign csr_pt_cap         = active[CONFIG_PT_CAP_LSB+:VTX_PT_WIDTH];
  assign csr_window         = active[CONFIG_WINDOW_LSB+:VTX_WINDOW_WIDTH];
  assign csr_vertex_min_sum = active[CONFIG_MIN_SUM_LSB+:VTX_SUM_WIDTH];
  assign csr_output_mode    = active[CONFIG_MODE_LSB+:MODE_BUS_WIDTH];

  wire [DATA_WIDTH-1:0] active_select = {
    csr_pt_min, {VTX_SELECT_PT_MIN_LSB - VTX_QUALITY_WIDTH{1'b0}}, csr_quality_min
  };
  wire [DATA_WIDTH-1:0] active_pt_cap = {{DATA_WIDTH - VTX_PT_WIDTH{1'b0}}, csr_pt_cap};
  wire [DATA_WIDTH-1:0] active_window = {{DATA_WIDTH - VTX_WINDOW_WIDTH{1'b0}}, csr_window};
  wire [DATA_WIDTH-1:0] active_min_sum = {{DATA_WIDTH - VTX_SUM_WIDTH{1'b0}}, csr_vertex_min_sum};
  wire [DATA_WIDTH:0] active_mode_padded = {{MODE_PAD_WIDTH{1'b0}}, csr_output_mode};
  wire [DATA_WIDTH-1:0] active_mode = active_mode_padded[DATA_WIDTH-1:0];

  // ---------------------------------------------------------------------------
  // Sticky bits and interrupt
  // ---------------------------------------------------------------------------
  reg [VTX_FLAG_WIDTH-1:0] sticky;
  reg [VTX_FLAG_WIDTH-1:0] irq_enable;

  wire [VTX_FLAG_WIDTH-1:0] sticky_set;
  wire [VTX_FLAG_WIDTH-1:0] sticky_clear = (write_accept & hit_sticky)
                                         ? apb_pwdata[VTX_FLAG_WIDTH-1:0]
                                           & strobe_mask[VTX_FLAG_WIDTH-1:0]
                                         : {VTX_FLAG_WIDTH{1'b0}};

  assign sticky_set[VTX_FLAG_CAPACITY] = in_error_capacity;
  assign sticky_set[VTX_FLAG_RANGE] = in_error_range;
  assign sticky_set[VTX_FLAG_FRAMING] = in_error_framing;
  assign sticky_set[VTX_FLAG_DISCARD] = in_discard;
  assign sticky_set[VTX_FLAG_HIST_SATURATE] = out_event_done
                                            & out_event_flags[VTX_FLAG_HIST_SATURATE];
  assign sticky_set[VTX_FLAG_NO_VERTEX] = out_event_done & out_event_flags[VTX_FLAG_NO_VERTEX];

  // A set and a clear with one edge leave the bit set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky     <= {VTX_FLAG_WIDTH{1'b0}};
      irq_enable <= {VTX_FLAG_WIDTH{1'b0}};
    end else begin
      sticky <= (sticky & ~sticky_clear) | sticky_set;
      if (write_accept && hit_irq_enable) begin
        irq_enable <= (irq_enable & ~strobe_mask[VTX_FLAG_WIDTH-1:0])
                    | (apb_pwdata[VTX_FLAG_WIDTH-1:0] & strobe_mask[VTX_FLAG_WIDTH-1:0]);
      end
    end
  end

  assign irq = |(sticky & irq_enable);

  // ---------------------------------------------------------------------------
  // Counters and last event
  // ---------------------------------------------------------------------------
  reg [COUNTER_WIDTH-1:0] event_count;
  reg [COUNTER_WIDTH-1:0] discard_count;
  reg [VTX_EVENT_ID_WIDTH-1:0] last_event_id;
  reg [VTX_FLAG_WIDTH-1:0] last_flags;
  reg [VTX_OUT_VERTEX_WIDTH-1:0] last_vertex;
  reg [VTX_SUM_WIDTH-1:0] last_sum0;
  reg [VTX_SUM_WIDTH-1:0] last_sum1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_count   <= {COUNTER_WIDTH{1'b0}};
      discard_count <= {COUNTER_WIDTH{1'b0}};
    end else begin
      event_count   <= event_count + {{COUNTER_WIDTH - 1{1'b0}}, out_event_done};
      discard_count <= discard_count + {{COUNTER_WIDTH - 1{1'b0}}, in_discard};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_event_id <= {VTX_EVENT_ID_WIDTH{1'b0}};
      last_flags    <= {VTX_FLAG_WIDTH{1'b0}};
      last_vertex   <= {VTX_OUT_VERTEX_WIDTH{1'b0}};
      last_sum0     <= {VTX_SUM_WIDTH{1'b0}};
      last_sum1     <= {VTX_SUM_WIDTH{1'b0}};
    end else if (out_event_done) begin
      last_event_id <= out_event_id;
      last_flags    <= out_event_flags;
      last_vertex   <= out_event_vertex;
      last_sum0     <= out_event_sum0;
      last_sum1     <= out_event_sum1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  wire [DATA_WIDTH-1:0] control_word;
  wire [DATA_WIDTH-1:0] status_word;

  assign control_word = {{DATA_WIDTH - 2{1'b0}}, commit_pending, csr_enable};
  assign status_word  = {{DATA_WIDTH - 4{1'b0}}, in_fill_bank, idle, empty, commit_pending};

  wire [DATA_WIDTH-1:0] read_value =
      ({DATA_WIDTH{hit_control}} & control_word)
    | ({DATA_WIDTH{hit_status}} & status_word)
    | ({DATA_WIDTH{hit_sticky}} & {{DATA_WIDTH - VTX_FLAG_WIDTH{1'b0}}, sticky})
    | ({DATA_WIDTH{hit_irq_enable}} & {{DATA_WIDTH - VTX_FLAG_WIDTH{1'b0}}, irq_enable})
    | ({DATA_WIDTH{hit_event_count}} & event_count)
    | ({DATA_WIDTH{hit_discard_count}} & discard_count)
    | ({DATA_WIDTH{hit_config_id}} & CONFIG_ID)
    | ({DATA_WIDTH{hit_last_event}} & {
         {DATA_WIDTH - VTX_LAST_FLAGS_LSB - VTX_FLAG_WIDTH{1'b0}}, last_flags, last_event_id
       })
    | ({DATA_WIDTH{hit_last_vertex}}
       & {{DATA_WIDTH - VTX_OUT_VERTEX_WIDTH{1'b0}}, last_vertex})
    | ({DATA_WIDTH{hit_last_sum0}} & {{DATA_WIDTH - VTX_SUM_WIDTH{1'b0}}, last_sum0})
    | ({DATA_WIDTH{hit_last_sum1}} & {{DATA_WIDTH - VTX_SUM_WIDTH{1'b0}}, last_sum1})
    | ({DATA_WIDTH{hit_select}} & staging_select)
    | ({DATA_WIDTH{hit_pt_cap}} & staging_pt_cap)
    | ({DATA_WIDTH{hit_window}} & staging_window)
    | ({DATA_WIDTH{hit_min_sum}} & staging_min_sum)
    | ({DATA_WIDTH{hit_mode}} & staging_mode)
    | ({DATA_WIDTH{hit_active_select}} & active_select)
    | ({DATA_WIDTH{hit_active_pt_cap}} & active_pt_cap)
    | ({DATA_WIDTH{hit_active_window}} & active_window)
    | ({DATA_WIDTH{hit_active_min_sum}} & active_min_sum)
    | ({DATA_WIDTH{hit_active_mode}} & active_mode);

  // Read data is zero outside the cycle that completes a read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata <= {DATA_WIDTH{1'b0}};
    end else if (sample && !apb_pwrite) begin
      apb_prdata <= read_value;
    end else begin
      apb_prdata <= {DATA_WIDTH{1'b0}};
    end
  end

  // Only the implemented bits of a written register are kept
  wire unused_bits = &{
    1'b0,
    apb_pprot,
    select_written[VTX_SELECT_PT_MIN_LSB-1:VTX_QUALITY_WIDTH],
    pt_cap_written[DATA_WIDTH-1:VTX_PT_WIDTH],
    window_written[DATA_WIDTH-1:VTX_WINDOW_WIDTH],
    min_sum_written[DATA_WIDTH-1:VTX_SUM_WIDTH],
    mode_written[DATA_WIDTH:MODE_BUS_WIDTH],
    staging_mode_padded[DATA_WIDTH],
    active_mode_padded[DATA_WIDTH]
  };

endmodule
