// UL ingress: port deskew and vector assembly in front of the tag checks and the elastic buffer.
module cm_ingress
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64,
    parameter int unsigned SKEW_WINDOW = 4,  // cycles a beat may lead or trail its port 0 beat
    parameter int unsigned PORT_FIFO_DEPTH = 8,
    parameter int unsigned ELASTIC_DEPTH = 32,
    localparam int unsigned N_PORT = N_ANT / PORT_ANT
) (
    input logic           clk,
    input logic           rst_n,
    input logic           ctl_all_enable,
    input logic           ctl_all_soft_reset,
    input cm_static_cfg_t ctl_all_static,

    // UL ports
    input  logic [N_PORT-1:0]             s_ul_tvalid,
    output logic [N_PORT-1:0]             s_ul_tready,
    input  logic [N_PORT-1:0][BEAT_W-1:0] s_ul_tdata,
    input  logic [N_PORT-1:0][ TAG_W-1:0] s_ul_tuser,
    input  logic [N_PORT-1:0]             s_ul_tlast,

    // Timing
    input logic                          tim_ing_ul_valid,
    input logic                          tim_ing_ul_sym_start,
    input logic         [    SLOT_W-1:0] tim_ing_ul_slot,
    input logic         [  SYMBOL_W-1:0] tim_ing_ul_symbol,
    input logic         [ABS_SLOT_W-1:0] tim_ing_ul_abs_slot,
    input cm_sym_type_e                  tim_ing_ul_sym_type,
    input cm_epoch_t                     tim_all_ul_epoch_cur,
    input cm_epoch_t                     tim_all_ul_epoch_next,

    // MAC array
    output logic                                ing_mac_vec_valid,
    input  logic                                mac_ing_vec_ready,
    output cm_vec_desc_t                        ing_mac_vec_desc,
    output logic         [N_ANT-1:0][CPX_W-1:0] ing_mac_vec_data,

    // Control
    output cm_alarm_t ing_ctl_alarm,
    output logic      ing_ctl_quiet
);

  // A head this old can no longer meet its partners. A partner taken W cycles
  // after the port 0 beat reaches its FIFO head when the port 0 beat is W+2
  // old, and a beat of another port can lead the port 0 beat by W as well.
  localparam int unsigned STALE_AGE_PORT0 = SKEW_WINDOW + 3;
  localparam int unsigned STALE_AGE_OTHER = 2 * SKEW_WINDOW + 3;
  localparam int unsigned KEY_W = TAG_W + 1;
  localparam int unsigned PORT_W = (N_PORT > 1) ? $clog2(N_PORT) : 1;

  typedef struct packed {
    logic [BEAT_W-1:0]  data;
    cm_tag_t            tag;
    logic               last;
    logic [STAMP_W-1:0] stamp;
  } port_beat_t;

  typedef struct packed {
    logic                  valid;
    logic [SLOT_W-1:0]     slot;
    logic [SYMBOL_W-1:0]   symbol;
    logic [ABS_SLOT_W-1:0] abs_slot;
    cm_sym_type_e          sym_type;
  } position_t;

  localparam int unsigned PORT_BEAT_W = $bits(port_beat_t);
  localparam int unsigned POSITION_W = $bits(position_t);

  // ---------------------------------------------------------------------------
  // CYCLE COUNTER AND PORT ENABLES
  // ---------------------------------------------------------------------------
  logic [STAMP_W-1:0] cycle_count;
  logic [ N_PORT-1:0] port_active;
  logic               soft_reset_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count   <= '0;
      soft_reset_s1 <= 1'b0;
    end else begin
      cycle_count   <= cycle_count + 1'b1;
      soft_reset_s1 <= ctl_all_soft_reset;
    end
  end

  // Ports 2 and 3 stay idle in 32-antenna runs
  always_comb begin
    for (int unsigned port = 0; port < N_PORT; port++) begin
      port_active[port] = (N_PORT < 4) || ctl_all_static.ant64 || (port < 2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_ul_tready <= '0;
    end else begin
      s_ul_tready <= {N_PORT{ctl_all_enable && !ctl_all_soft_reset}};
    end
  end

  // ---------------------------------------------------------------------------
  // INPUT REGISTERS
  // ---------------------------------------------------------------------------
  logic       [N_PORT-1:0] beat_valid_s1;
  port_beat_t [N_PORT-1:0] beat_s1;
  position_t               position_s1;
  logic       [N_PORT-1:0] port_take;

  assign port_take = s_ul_tvalid & s_ul_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= '0;
    end else begin
      beat_valid_s1 <= port_take & port_active & {N_PORT{!ctl_all_soft_reset}};
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < N_PORT; port++) begin
      if (port_take[port]) begin
        beat_s1[port].data  <= s_ul_tdata[port];
        beat_s1[port].tag   <= cm_tag_t'(s_ul_tuser[port]);
        beat_s1[port].last  <= s_ul_tlast[port];
        beat_s1[port].stamp <= cycle_count;
      end
    end
    if (port_take[0]) begin
      position_s1.valid    <= tim_ing_ul_valid;
      position_s1.slot     <= tim_ing_ul_slot;
      position_s1.symbol   <= tim_ing_ul_symbol;
      position_s1.abs_slot <= tim_ing_ul_abs_slot;
      position_s1.sym_type <= tim_ing_ul_sym_type;
    end
  end

  // ---------------------------------------------------------------------------
  // DESKEW FIFOS
  // ---------------------------------------------------------------------------
  logic       [N_PORT-1:0] fifo_ready;
  logic       [N_PORT-1:0] head_valid;
  logic       [N_PORT-1:0] head_pop;
  port_beat_t [N_PORT-1:0] head_beat;
  position_t               head_position;
  logic                    position_ready;
  logic                    position_valid;
  logic       [N_PORT-1:0] fifo_overrun;

  for (genvar port = 0; port < N_PORT; port++) begin : g_port_fifo
    cm_fifo #(
        .DEPTH(PORT_FIFO_DEPTH),
        .WIDTH(PORT_BEAT_W)
    ) u_port_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (ctl_all_soft_reset || !port_active[port]),
        .in_valid (beat_valid_s1[port]),
        .in_ready (fifo_ready[port]),
        .in_data  (beat_s1[port]),
        .out_valid(head_valid[port]),
        .out_ready(head_pop[port]),
        .out_data (head_beat[port])
    );
  end

  // Port 0 positions move in step with the port 0 beats
  cm_fifo #(
      .DEPTH(PORT_FIFO_DEPTH),
      .WIDTH(POSITION_W)
  ) u_position_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctl_all_soft_reset),
      .in_valid (beat_valid_s1[0] && fifo_ready[0]),
      .in_ready (position_ready),
      .in_data  (position_s1),
      .out_valid(position_valid),
      .out_ready(head_pop[0]),
      .out_data (head_position)
  );

  assign fifo_overrun = beat_valid_s1 & ~fifo_ready & {N_PORT{!ctl_all_soft_reset}};

  // ---------------------------------------------------------------------------
  // VECTOR ASSEMBLY
  // ---------------------------------------------------------------------------
  logic [      N_PORT-1:0][KEY_W-1:0] head_key;
  logic [      N_PORT-1:0]            head_stale;
  logic [      N_PORT-1:0]            head_match;
  logic [      N_PORT-1:0]            head_ahead;
  logic [      N_PORT-1:0]            head_drop;
  logic [      N_PORT-1:0]            head_behind;
  logic                               behind_any;
  logic                               vector_form;
  logic                               stale_any;
  logic                               drop_differs;
  logic                               drop_tag_error;
  logic [       KEY_W-1:0]            stale_key;
  logic [      PORT_W-1:0]            stale_port;
  logic [      SLOT_W-1:0]            stale_slot;
  logic [    SYMBOL_W-1:0]            stale_symbol;
  logic [SUBCARRIER_W-1:0]            stale_subcarrier;

  always_comb begin
    for (int unsigned port = 0; port < N_PORT; port++) begin
      head_key[port] = {head_beat[port].tag, head_beat[port].last};
      head_match[port] = !port_active[port] || (head_valid[port] && head_key[port] == head_key[0]);
      head_stale[port] = port_active[port] && head_valid[port] &&
          ((cycle_count - head_beat[port].stamp) >=
          STAMP_W'((port == 0) ? STALE_AGE_PORT0 : STALE_AGE_OTHER));
    end
    vector_form = head_valid[0] && (&head_match);

    // A head behind the port 0 head in its symbol has lost its port 0 beat
    for (int unsigned port = 0; port < N_PORT; port++) begin
      head_behind[port] = port != 0 && port_active[port] && head_valid[port] && head_valid[0] &&
          head_beat[port].tag.slot == head_beat[0].tag.slot &&
          head_beat[port].tag.symbol == head_beat[0].tag.symbol &&
          head_beat[port].tag.subcarrier < head_beat[0].tag.subcarrier;
    end
    behind_any = |head_behind;

    // Lowest stale port gives the reference
    stale_any  = |head_stale;
    stale_port = '0;
    for (int port = N_PORT - 1; port >= 0; port--) begin
      if (head_stale[port]) stale_port = PORT_W'(port);
    end
    stale_key        = head_key[stale_port];
    stale_slot       = head_beat[stale_port].tag.slot;
    stale_symbol     = head_beat[stale_port].tag.symbol;
    stale_subcarrier = head_beat[stale_port].tag.subcarrier;

    // Heads that are not ahead of the reference go with it. A head ahead
    // belongs to a later vector whose own beat on the reference port is due.
    drop_differs     = 1'b0;
    for (int unsigned port = 0; port < N_PORT; port++) begin
      head_ahead[port] = head_beat[port].tag.slot != stale_slot ||
          head_beat[port].tag.symbol != stale_symbol ||
          head_beat[port].tag.subcarrier > stale_subcarrier;
      head_drop[port] = port_active[port] && head_valid[port] && !head_ahead[port];
      if (head_drop[port] && head_key[port] != stale_key) drop_differs = 1'b1;
    end

    // Every active port held a beat of this position, so the ports disagree
    drop_tag_error = (head_drop == port_active) && drop_differs;

    if (vector_form) head_pop = port_active;
    else if (behind_any) head_pop = head_behind;
    else if (stale_any) head_pop = head_drop;
    else head_pop = '0;
  end

  // Assembled vector
  logic                               vector_valid_s2;
  logic      [  N_ANT-1:0][CPX_W-1:0] vector_data_s2;
  cm_tag_t                            vector_tag_s2;
  logic                               vector_last_s2;
  logic      [STAMP_W-1:0]            vector_stamp_s2;
  position_t                          vector_position_s2;
  logic                               skew_tag_error_s2;
  logic                               skew_underrun_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_valid_s2   <= 1'b0;
      skew_tag_error_s2 <= 1'b0;
      skew_underrun_s2  <= 1'b0;
    end else begin
      vector_valid_s2 <= vector_form && !ctl_all_soft_reset;
      skew_tag_error_s2 <= !vector_form && !behind_any && stale_any && !ctl_all_soft_reset &&
          drop_tag_error;
      skew_underrun_s2 <= !vector_form && !ctl_all_soft_reset &&
          (behind_any || (stale_any && !drop_tag_error));
    end
  end

  always_ff @(posedge clk) begin
    if (vector_form) begin
      for (int unsigned port = 0; port < N_PORT; port++) begin
        for (int unsigned antenna = 0; antenna < PORT_ANT; antenna++) begin
          vector_data_s2[port*PORT_ANT+antenna] <= port_active[port] ?
              head_beat[port].data[antenna*CPX_W+:CPX_W] : '0;
        end
      end
      vector_tag_s2      <= head_beat[0].tag;
      vector_last_s2     <= head_beat[0].last;
      vector_stamp_s2    <= head_beat[0].stamp;
      vector_position_s2 <= head_position;
    end
  end

  // ---------------------------------------------------------------------------
  // TAG CHECKS AND ELASTIC BUFFER
  // ---------------------------------------------------------------------------
  logic         check_pass_s3;
  logic         check_fail_s3;
  logic         check_short_symbol;
  logic         buffer_overrun;
  cm_vec_desc_t vector_desc_s2;

  assign vector_desc_s2 = '{
          tag: vector_tag_s2,
          last: vector_last_s2,
          sym_type: vector_position_s2.sym_type,
          abs_slot: vector_position_s2.abs_slot,
          arrival: vector_stamp_s2
      };

  cm_ingress_check u_check (
      .clk                  (clk),
      .rst_n                (rst_n),
      .soft_reset           (ctl_all_soft_reset),
      .n_prb                (ctl_all_static.n_prb),
      .tim_ing_ul_sym_start (tim_ing_ul_sym_start),
      .tim_ing_ul_slot      (tim_ing_ul_slot),
      .tim_ing_ul_symbol    (tim_ing_ul_symbol),
      .tim_all_ul_epoch_cur (tim_all_ul_epoch_cur),
      .tim_all_ul_epoch_next(tim_all_ul_epoch_next),
      .vector_valid_s2      (vector_valid_s2),
      .vector_tag_s2        (vector_tag_s2),
      .vector_last_s2       (vector_last_s2),
      .position_valid_s2    (vector_position_s2.valid),
      .position_slot_s2     (vector_position_s2.slot),
      .position_symbol_s2   (vector_position_s2.symbol),
      .position_abs_slot_s2 (vector_position_s2.abs_slot),
      .check_pass_s3        (check_pass_s3),
      .check_fail_s3        (check_fail_s3),
      .short_symbol         (check_short_symbol)
  );

  cm_ingress_buffer #(
      .N_ANT(N_ANT),
      .DEPTH(ELASTIC_DEPTH)
  ) u_buffer (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_reset       (ctl_all_soft_reset),
      .vector_valid_s2  (vector_valid_s2),
      .vector_data_s2   (vector_data_s2),
      .vector_desc_s2   (vector_desc_s2),
      .check_pass_s3    (check_pass_s3),
      .overrun          (buffer_overrun),
      .ing_mac_vec_valid(ing_mac_vec_valid),
      .mac_ing_vec_ready(mac_ing_vec_ready),
      .ing_mac_vec_desc (ing_mac_vec_desc),
      .ing_mac_vec_data (ing_mac_vec_data)
  );

  // ---------------------------------------------------------------------------
  // ALARMS
  // ---------------------------------------------------------------------------
  localparam int unsigned EVENT_W = $clog2(N_PORT + 2) + 1;

  logic [EVENT_W-1:0] tag_error_events;
  logic [EVENT_W-1:0] underrun_events;
  logic [EVENT_W-1:0] overrun_events;
  logic               tag_error_pulse;
  logic               underrun_pulse;
  logic               overrun_pulse;

  always_comb begin
    tag_error_events = EVENT_W'(skew_tag_error_s2) + EVENT_W'(check_fail_s3);
    underrun_events  = EVENT_W'(skew_underrun_s2) + EVENT_W'(check_short_symbol);
    overrun_events   = EVENT_W'(buffer_overrun);
    for (int unsigned port = 0; port < N_PORT; port++) begin
      overrun_events = overrun_events + EVENT_W'(fifo_overrun[port]);
    end
  end

  cm_ingress_alarm #(
      .EVENT_W(EVENT_W)
  ) u_tag_error_alarm (
      .clk       (clk),
      .rst_n     (rst_n),
      .soft_reset(ctl_all_soft_reset),
      .events    (tag_error_events),
      .pulse     (tag_error_pulse)
  );

  cm_ingress_alarm #(
      .EVENT_W(EVENT_W)
  ) u_underrun_alarm (
      .clk       (clk),
      .rst_n     (rst_n),
      .soft_reset(ctl_all_soft_reset),
      .events    (underrun_events),
      .pulse     (underrun_pulse)
  );

  cm_ingress_alarm #(
      .EVENT_W(EVENT_W)
  ) u_overrun_alarm (
      .clk       (clk),
      .rst_n     (rst_n),
      .soft_reset(ctl_all_soft_reset),
      .events    (overrun_events),
      .pulse     (overrun_pulse)
  );

  always_comb begin
    ing_ctl_alarm           = '0;
    ing_ctl_alarm.tag_error = tag_error_pulse;
    ing_ctl_alarm.underrun  = underrun_pulse;
    ing_ctl_alarm.overrun   = overrun_pulse;
  end

  // Everything is flushed in the first soft reset cycle
  assign ing_ctl_quiet = ctl_all_soft_reset && soft_reset_s1;

endmodule
