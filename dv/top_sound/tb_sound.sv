// Top-level testbench of the sounding-to-weights path.
module tb_sound #(
    parameter int unsigned N_ANT = 64
);
  import cm_pkg::*;
  import cm_tb_pkg::*;
  import cm_tb_test_pkg::*;
  import cm_sound_test_pkg::*;

  `include "cm_tb_harness.svh"

  // ---------------------------------------------------------------------------
  // RESET TIMING
  // ---------------------------------------------------------------------------
  // The reset tests must land inside an averaging pass, which lasts W + 12
  // cycles (21 at 16 antennas). No port or register shows its start, and the
  // model knows it only to within the 400-cycle transfer slack, so the start
  // is read here. It places the reset and is never compared.
  always @(posedge clk) begin
    if (sys.rst_n === 1'b1 && dut.seq_cov_avg_start === 1'b1) observed_avg_start.push_back(sys.cycle);
  end

  // ---------------------------------------------------------------------------
  // JOB PROBES
  // ---------------------------------------------------------------------------
  // Internal job boundaries for the cycle test, the write-back reset and the
  // restart in an averaging pass. No port shows them, and they are measured
  // or used to place stimulus only.
  always @(posedge clk) begin
    if (sys.rst_n === 1'b1) begin
      if (dut.seq_cov_avg_start === 1'b1) probe_avg_start.push_back(sys.cycle);
      if (dut.sel_ws_wr_valid === 1'b1) probe_weight_write.push_back(sys.cycle);
      if (dut.seq_trk_wb_start === 1'b1) probe_wback_start.push_back(sys.cycle);
      if (dut.trk_seq_wb_done === 1'b1) probe_wback_done.push_back(sys.cycle);
      if (dut.cov_seq_avg_done === 1'b1) probe_avg_done.push_back(sys.cycle);
      if (dut.tim_seq_restart === 1'b1) probe_restart.push_back(sys.cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // POSITION PROBES
  // ---------------------------------------------------------------------------
  // The published position moves as one, so no event may come without the
  // valid flag of its direction. The disable tests check the record.
  logic ul_valid_last = 1'b0;
  logic dl_valid_last = 1'b0;
  always @(posedge clk) begin
    if (sys.rst_n === 1'b1) begin
      if (dut.tim_ws_ul_slot_start === 1'b1) probe_ul_slot_start.push_back(sys.cycle);
      if (dut.tim_all_realign === 1'b1) probe_realign.push_back(sys.cycle);
      if ((dut.tim_ing_ul_sym_start !== 1'b0 || dut.tim_ws_ul_slot_start !== 1'b0 || dut.tim_all_realign !== 1'b0) &&
              dut.tim_ing_ul_valid !== 1'b1 ||
          (dut.tim_ing_dl_sym_start !== 1'b0 || dut.tim_ws_dl_slot_start !== 1'b0) && dut.tim_ing_dl_valid !== 1'b1)
        probe_event_invalid.push_back(sys.cycle);
      if (ul_valid_last === 1'b1 && dut.tim_ing_ul_valid !== 1'b1) probe_ul_valid_fall.push_back(sys.cycle);
      if (dl_valid_last === 1'b1 && dut.tim_ing_dl_valid !== 1'b1) probe_dl_valid_fall.push_back(sys.cycle);
    end
    ul_valid_last <= dut.tim_ing_ul_valid;
    dl_valid_last <= dut.tim_ing_dl_valid;
  end

  // ---------------------------------------------------------------------------
  // PORT RULES
  // ---------------------------------------------------------------------------
  property p_hold_until_taken(logic valid, logic ready, logic [BEAT_W+TAG_W:0] payload);
    @(posedge clk) disable iff (!sys.rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_beam_hold :
  assert property (p_hold_until_taken(beam.tvalid, beam.tready, {beam.tdata, beam.tuser, beam.tlast}));

  a_axi_aw_hold :
  assert property (@(posedge clk) disable iff (!sys.rst_n) axi.awvalid && !axi.awready |=> axi.awvalid && $stable(
      {axi.awaddr, axi.awlen, axi.awid}
  ));

  a_axi_w_hold :
  assert property (@(posedge clk) disable iff (!sys.rst_n) axi.wvalid && !axi.wready |=> axi.wvalid && $stable(
      {axi.wdata, axi.wstrb, axi.wlast}
  ));

  // Nothing is accepted while the block is in reset
  a_ul_ready_in_reset :
  assert property (@(posedge clk) !sys.rst_n |-> ul_tready == '0);

  a_apb_ready_in_reset :
  assert property (@(posedge clk) !sys.rst_n |-> !apb.pready);

  a_axi_bready_in_reset :
  assert property (@(posedge clk) !sys.rst_n |-> !axi.bready);

  a_beam_quiet_in_reset :
  assert property (@(posedge clk) !sys.rst_n |-> !beam.tvalid && !axi.awvalid && !axi.wvalid);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!sys.rst_n) !$isunknown(
      {beam.tvalid, ul_tready, apb.pready, axi.awvalid, axi.wvalid, axi.bready, sys.irq}
  ));

  // ---------------------------------------------------------------------------
  // TEST
  // ---------------------------------------------------------------------------
  initial begin
    cm_sound_test test;
    sys.rst_n = 1'b0;
    sys.frame_pulse = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    ul.tvalid = '0;
    beam.tready = 1'b1;
    axi.awready = 1'b0;
    axi.wready = 1'b0;
    axi.bvalid = 1'b0;
    test = new(sys, ul, beam, apb, axi, N_ANT);
    test.run();
    $finish;
  end
endmodule
