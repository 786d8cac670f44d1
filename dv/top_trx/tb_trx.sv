// Top-level testbench of the TRX64 downlink path.
module tb_trx;
  import cm_pkg::*;
  import cm_tb_pkg::*;
  import cm_trx_test_pkg::*;

  `include "cm_trx_harness.svh"

  // ---------------------------------------------------------------------------
  // POSITION PROBES
  // ---------------------------------------------------------------------------
  // The published positions move as one, so no event may come without the
  // valid flag of its direction. The disable test checks the record.
  logic ul_valid_last = 1'b0;
  logic dl_valid_last = 1'b0;
  always @(posedge clk) begin
    if (sys.rst_n === 1'b1) begin
      if (dut.tim_ws_ul_slot_start === 1'b1) cm_sound_test_pkg::probe_ul_slot_start.push_back(sys.cycle);
      if (dut.tim_all_realign === 1'b1) cm_sound_test_pkg::probe_realign.push_back(sys.cycle);
      if ((dut.tim_ing_ul_sym_start !== 1'b0 || dut.tim_ws_ul_slot_start !== 1'b0 || dut.tim_all_realign !== 1'b0) &&
              dut.tim_ing_ul_valid !== 1'b1 ||
          (dut.tim_ing_dl_sym_start !== 1'b0 || dut.tim_ws_dl_slot_start !== 1'b0) && dut.tim_ing_dl_valid !== 1'b1)
        cm_sound_test_pkg::probe_event_invalid.push_back(sys.cycle);
      if (ul_valid_last === 1'b1 && dut.tim_ing_ul_valid !== 1'b1) cm_sound_test_pkg::probe_ul_valid_fall.push_back(sys.cycle);
      if (dl_valid_last === 1'b1 && dut.tim_ing_dl_valid !== 1'b1) cm_sound_test_pkg::probe_dl_valid_fall.push_back(sys.cycle);
    end
    ul_valid_last <= dut.tim_ing_ul_valid;
    dl_valid_last <= dut.tim_ing_dl_valid;
  end

  initial begin
    cm_trx_test test;
    sys.rst_n = 1'b1;
    sys.frame_pulse = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    ul.tvalid = '0;
    beam.tready = 1'b1;
    axi.awready = 1'b0;
    axi.wready = 1'b0;
    axi.bvalid = 1'b0;
    dl_in.tvalid = 1'b0;
    dl_out.tready = '1;
    test = new(sys, ul, beam, apb, axi, dl_in, dl_out, N_ANT);
    #(CLK_HALF_NS * 0.5ns);
    sys.rst_n = 1'b0;
    test.run();
    $finish;
  end
endmodule
