// UL ingress: port deskew and vector assembly in front of the tag checks and the elastic buffer.
module cm_ingress
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64,
    parameter int unsigned SKEW_WINDOW = 4,  // cycles a beat may lead or trail its port 0 beat
    parameter int unsigned ELASTIC_DEPTH = 32,
    localparam int unsigned N_PORT = N_ANT / PORT_ANT
) (
    input logic           clk,
    input logic           rst_n,
    input logic           ctl_all_enable,
    input logic           ctl_all_soft_reset,
    input logic           ctl_ing_soft_request,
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
    input logic                          tim_all_realign,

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

  // A beat that leads its port 0 beat by W waits for a partner that trails by
  // W, 2W+1 cycles, while a burst brings one beat a cycle. The head register
  // and the FIFO behind it hold 2W+2 beats, one more than that, because the
  // FIFO ready does not see a pop in the same cycle.
  localparam int unsigned PORT_FIFO_DEPTH = 2 * SKEW_WINDOW + 1;
  localparam int unsigned AGE_MAX = STALE_AGE_OTHER;
  localparam int unsigned AGE_W = $clog2(AGE_MAX + 1);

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
    logic                  restart;   // first port 0 beat since a realignment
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

  // Ports 2 and 3 stay idle in 32-antenna runs. The antenna count is static
  // and tready is low in the first cycle after reset, so a registered copy is
  // settled before any beat is taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < N_PORT; port++) begin
        port_active[port] <= (N_PORT < 4) || (port < 2);
      end
    end else begin
      for (int unsigned port = 0; port < N_PORT; port++) begin
        port_active[port] <= (N_PORT < 4) || ctl_all_static.ant64 || (port < 2);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_ul_tready <= '0;
    end else begin
      s_ul_tready <= {N_PORT{ctl_all_enable && !ctl_all_soft_reset && !ctl_ing_soft_request}};
    end
  end

  // ---------------------------------------------------------------------------
  // INPUT REGISTERS
  // ---------------------------------------------------------------------------
  logic       [N_PORT-1:0] beat_valid_s1;
  port_beat_t [N_PORT-1:0] beat_s1;
  position_t               position_s1;
  logic       [N_PORT-1:0] port_take;
  logic                    realign_pending;
  logic                    restart_lost_s1;
  logic       [N_PORT-1:0] fifo_ready;
  logic       [N_PORT-1:0] fifo_push;

  assign port_take = s_ul_tvalid & s_ul_tready;

  // Realignment mark for the next port 0 beat. A marked beat that finds its
  // FIFO full hands the mark on to the beat after it.
  assign restart_lost_s1 = fifo_push[0] && !fifo_ready[0] && position_s1.restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_pending <= 1'b0;
    end else if (ctl_all_soft_reset) begin
      realign_pending <= 1'b0;
    end else begin
      realign_pending <= (realign_pending || tim_all_realign || restart_lost_s1) && !port_take[0];
    end
  end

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
      position_s1.restart  <= realign_pending || tim_all_realign || restart_lost_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // DESKEW FIFOS AND HEAD REGISTERS
  // ---------------------------------------------------------------------------
  // Every port keeps its head beat and the age of that beat in flops, so the
  // decision below starts from registers. A beat reaches an empty head register
  // straight from the input register and otherwise waits in the FIFO.
  logic       [N_PORT-1:0]            fifo_valid;
  logic       [N_PORT-1:0]            fifo_pop;
  port_beat_t [N_PORT-1:0]            fifo_beat;
  logic       [N_PORT-1:0][AGE_W-1:0] fifo_age;  // age of the FIFO front in the next cycle
  logic       [N_PORT-1:0]            head_valid;
  logic       [N_PORT-1:0]            head_load;
  logic       [N_PORT-1:0]            head_pop;
  port_beat_t [N_PORT-1:0]            head_beat;
  logic       [N_PORT-1:0][AGE_W-1:0] head_age;
  position_t                          fifo_position;
  position_t                          head_position;
  logic       [N_PORT-1:0]            fifo_overrun;

  for (genvar port = 0; port < N_PORT; port++) begin : g_port_fifo
    logic [STAMP_W-1:0] fifo_distance;

    assign head_load[port] = !head_valid[port] || head_pop[port];
    assign fifo_pop[port]  = head_load[port] && fifo_valid[port];
    assign fifo_push[port] = beat_valid_s1[port] && !(head_load[port] && !fifo_valid[port]);

    // Port 0 positions travel with the port 0 beats
    if (port == 0) begin : g_with_position
      logic [PORT_BEAT_W+POSITION_W-1:0] fifo_word;

      cm_fifo #(
          .DEPTH(PORT_FIFO_DEPTH),
          .WIDTH(PORT_BEAT_W + POSITION_W)
      ) u_port_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (ctl_all_soft_reset),
          .in_valid (fifo_push[port]),
          .in_ready (fifo_ready[port]),
          .in_data  ({beat_s1[port], position_s1}),
          .out_valid(fifo_valid[port]),
          .out_ready(fifo_pop[port]),
          .out_data (fifo_word)
      );

      assign fifo_beat[port] = port_beat_t'(fifo_word[POSITION_W+:PORT_BEAT_W]);
      assign fifo_position   = position_t'(fifo_word[POSITION_W-1:0]);
    end else begin : g_beat_only
      cm_fifo #(
          .DEPTH(PORT_FIFO_DEPTH),
          .WIDTH(PORT_BEAT_W)
      ) u_port_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (ctl_all_soft_reset || !port_active[port]),
          .in_valid (fifo_push[port]),
          .in_ready (fifo_ready[port]),
          .in_data  (beat_s1[port]),
          .out_valid(fifo_valid[port]),
          .out_ready(fifo_pop[port]),
          .out_data (fifo_beat[port])
      );
    end

    // Saturates, since every age past the stale limits acts alike
    assign fifo_distance = cycle_count - fifo_beat[port].stamp;
    assign fifo_age[port] = (fifo_distance >= STAMP_W'(AGE_MAX)) ? AGE_W'(AGE_MAX) :
        AGE_W'(fifo_distance) + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid[port] <= 1'b0;
      end else if (ctl_all_soft_reset || !port_active[port]) begin
        head_valid[port] <= 1'b0;
      end else if (head_load[port]) begin
        head_valid[port] <= fifo_valid[port] || beat_valid_s1[port];
      end
    end

    always_ff @(posedge clk) begin
      if (head_load[port]) begin
        head_beat[port] <= fifo_valid[port] ? fifo_beat[port] : beat_s1[port];
        head_age[port]  <= fifo_valid[port] ? fifo_age[port] : AGE_W'(2);
      end else if (head_age[port] != AGE_W'(AGE_MAX)) begin
        head_age[port] <= head_age[port] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_load[0]) head_position <= fifo_valid[0] ? fifo_position : position_s1;
  end

  assign fifo_overrun = fifo_push & ~fifo_ready & {N_PORT{!ctl_all_soft_reset}};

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
          head_age[port] >= AGE_W'((port == 0) ? STALE_AGE_PORT0 : STALE_AGE_OTHER);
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
    // In another symbol only a lower subcarrier counts as ahead, so a beat
    // whose slot or symbol field alone is corrupted leaves with its vector.
    drop_differs     = 1'b0;
    for (int unsigned port = 0; port < N_PORT; port++) begin
      if (head_beat[port].tag.slot == stale_slot && head_beat[port].tag.symbol == stale_symbol) begin
        head_ahead[port] = head_beat[port].tag.subcarrier > stale_subcarrier;
      end else begin
        head_ahead[port] = head_beat[port].tag.subcarrier < stale_subcarrier;
      end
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
  logic                               restart_carry;

  // A marked port 0 head removed at deskew passes its mark to the next vector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_carry <= 1'b0;
    end else if (ctl_all_soft_reset) begin
      restart_carry <= 1'b0;
    end else if (vector_form) begin
      restart_carry <= 1'b0;
    end else if (head_pop[0] && head_position.restart) begin
      restart_carry <= 1'b1;
    end
  end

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
      vector_tag_s2              <= head_beat[0].tag;
      vector_last_s2             <= head_beat[0].last;
      vector_stamp_s2            <= head_beat[0].stamp;
      vector_position_s2         <= head_position;
      vector_position_s2.restart <= head_position.restart || restart_carry;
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
      .vector_restart_s2    (vector_position_s2.restart),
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
