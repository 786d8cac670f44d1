// Assertions for the playout buffer of both egress units.
module cm_playout_buffer_chk
  import cm_pkg::*;
#(
    parameter  int unsigned DEPTH     = 128,
    parameter  int unsigned LATENCY   = 112,
    parameter  bit          LATE_DROP = 1'b0,
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1),
    localparam int unsigned DUE_W     = $clog2(DEPTH + 2),
    localparam int unsigned LINE_W    = LATENCY - 3,
    localparam int unsigned POS_W     = $clog2(LINE_W)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               ctl_all_soft_reset,
    input logic               in_valid,
    input logic [STAMP_W-1:0] in_arrival,
    input logic               entry_valid_s1,
    input logic [COUNT_W-1:0] count,
    input logic               write,
    input logic               drop,
    input logic               fetch,
    input logic               load,
    input logic               out_free,
    input logic               head_fetched,
    input logic               on_time_s1,
    input logic [  POS_W-1:0] position_s1,
    input logic [ LINE_W-1:0] due_line,
    input logic [  DUE_W-1:0] due_count,
    input logic [  POS_W-1:0] tail,
    input logic               tail_valid,
    input logic [  POS_W-1:0] insert_position
);

  localparam int unsigned HOLD = DEPTH + 1;  // RAM and fetched head

  // Vectors accepted from the array and not yet presented
  logic [COUNT_W:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= '0;
    else if (ctl_all_soft_reset) held <= '0;
    else held <= held + (COUNT_W + 1)'(write) - (COUNT_W + 1)'(load);
  end

  // ---------------------------------------------------------------------------
  // DUE CYCLE MODEL
  // ---------------------------------------------------------------------------
  // Own cycle count, unwrapped, and the due cycle of every held vector from
  // the specification's age rule, so that no wrapped comparison is involved.
  // A vector is not due before the cycle after the one written ahead of it.
  longint now;
  logic [STAMP_W-1:0] stamp;
  longint arriving_due;
  bit arriving_on_time;
  longint due_ring[HOLD];
  bit on_time_ring[HOLD];
  int unsigned ring_write;
  int unsigned ring_read;
  int unsigned ring_count;
  int unsigned ring_due;  // held vectors whose due cycle is at most the next cycle
  longint last_due;  // of the last vector written
  longint write_due;
  longint head_due;
  bit head_on_time;
  logic busy_s1;  // output held or loaded in the previous cycle

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
      stamp <= '0;
      arriving_due <= 0;
      arriving_on_time <= 1'b0;
      ring_write <= 0;
      ring_read <= 0;
      ring_count <= 0;
      last_due <= 0;
      busy_s1 <= 1'b0;
    end else begin
      now   <= now + 1;
      stamp <= stamp + 1'b1;
      if (in_valid) begin
        arriving_on_time <= (STAMP_W'(stamp - in_arrival) <= STAMP_W'(LATENCY - 4));
        if (STAMP_W'(stamp - in_arrival) <= STAMP_W'(LATENCY - 4))
          arriving_due <= now + longint'(LATENCY) - longint'(STAMP_W'(stamp - in_arrival));
        else arriving_due <= now + 4;
      end
      busy_s1 <= !out_free || load;
      if (ctl_all_soft_reset) begin
        ring_write <= 0;
        ring_read  <= 0;
        ring_count <= 0;
        last_due   <= 0;
      end else begin
        if (write) begin
          due_ring[ring_write] <= write_due;
          last_due <= write_due;
          on_time_ring[ring_write] <= arriving_on_time;
          ring_write <= (ring_write + 1) % HOLD;
        end
        if (load) ring_read <= (ring_read + 1) % HOLD;
        ring_count <= ring_count + 32'(write) - 32'(load);
      end
    end
  end

  // Due cycles rise along the ring, so the due vectors are a leading run
  always_comb begin
    write_due = (arriving_due > last_due) ? arriving_due : last_due + 1;
    ring_due  = 0;
    for (int unsigned index = 0; index < ring_count; index++) begin
      if (due_ring[(ring_read+index)%HOLD] > now + 1) break;
      ring_due = index + 1;
    end
    head_due = due_ring[ring_read];
    head_on_time = on_time_ring[ring_read];
  end

  // BUFFER
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_fetch_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) fetch |-> count != '0);

  a_load_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> head_fetched);

  a_no_write_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> count != COUNT_W'(DEPTH));

  a_write_follows_input :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> $past(in_valid) && entry_valid_s1);

  a_write_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_all_soft_reset)
    entry_valid_s1 |-> write != drop);

  // Nothing is presented that did not arrive
  a_load_has_vector :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> held != '0);

  a_held_matches :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_all_soft_reset)
    32'(held) == 32'(count) + 32'(head_fetched));

  a_nothing_loaded_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_all_soft_reset |-> !load && !write);

  // DUE POINTER
  a_on_time_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_all_soft_reset)
    entry_valid_s1 |-> on_time_s1 == arriving_on_time);

  // The pointer passes exactly the held vectors that are due by the next cycle
  a_due_pointer_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_all_soft_reset)
    32'(due_count) == ring_due);

  a_due_count_held :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_all_soft_reset)
    32'(due_count) <= 32'(count) + 32'(head_fetched));

  a_tail_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tail_valid == (due_line != '0));

  a_tail_is_highest :
  assert property (@(posedge clk) disable iff (!rst_n)
    tail_valid |-> (due_line >> tail) == LINE_W'(1));

  a_passes_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_all_soft_reset)
    write |-> (due_line >> (32'(insert_position) + 1)) == '0);

  // Under the contract no vector waits for the pass of the one ahead of it
  a_on_time_at_own_position :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_all_soft_reset)
    write && on_time_s1 && write_due == arriving_due |-> insert_position == position_s1);

  // PRESENTATION
  a_never_early :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> head_due <= now + 1);

  // A due head leaves as soon as the output is free, however long it waited
  a_due_head_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_all_soft_reset)
    head_fetched && out_free && ring_count != 0 && head_due <= now + 1 |-> load);

  // An on-time vector leaves after its due cycle only behind a held output
  a_late_only_behind_stall :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_all_soft_reset)
    load && head_on_time && head_due < now + 1 |-> busy_s1);

  if (LATE_DROP) begin : g_late_drop
    // Nothing leaves late without a drop
    a_late_dropped :
    assert property (@(posedge clk) disable iff (!rst_n || ctl_all_soft_reset)
      entry_valid_s1 && !arriving_on_time |-> drop && !write);

    a_held_on_time :
    assert property (@(posedge clk) disable iff (!rst_n || ctl_all_soft_reset)
      load |-> head_on_time);
  end

endmodule

bind cm_playout_buffer cm_playout_buffer_chk #(
    .DEPTH    (DEPTH),
    .LATENCY  (LATENCY),
    .LATE_DROP(LATE_DROP)
) u_cm_playout_buffer_chk (.*);
