// =============================================================================
// dmg_gls_known_check.sv : known control outputs of a gate-level top
// =============================================================================

`timescale 1ns / 1ps

module dmg_gls_known_check #(
  parameter bit VARIANT_A    = 1'b0,
  parameter int FAULTS_SHOWN = 10
) (
  input logic clk,
  input logic rst_n,
  input logic apb_psel,
  input logic apb_penable,
  input logic apb_pready,
  input logic apb_pslverr,
  input logic irq,
  input logic out_tvalid,
  input logic out_tlast,
  input logic info_tready,
  input logic coded_tvalid,
  input logic coded_tlast
);
  import dmg_tb_pkg::now;

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  int reset_cycles   = 0;
  int release_cycles = 0;
  int faults         = 0;
  int unknown_start  = 0;
  int reset_accesses = 0;
  bit seen_reset     = 1'b0;

  function automatic void fault(string name, logic value, string rule);
    faults++;
    if (faults <= FAULTS_SHOWN)
      $display("known check: cycle %0d, %s is %b, %s", now(), name, value, rule);
  endfunction

  // A value that the Interface gives in reset
  function automatic void expect_value(string name, logic value, logic expected);
    if (value !== expected) fault(name, value, $sformatf("%b in reset", expected));
  endfunction

  function automatic void expect_known(string name, logic value);
    if ($isunknown(value)) fault(name, value, "must be known after reset");
  endfunction

  // ---------------------------------------------------------------------------
  // Start state
  // ---------------------------------------------------------------------------
  // Outputs before the first reset show that the run started from X, since a
  // run with known start values would pass the checks below without meaning.
  initial begin
    #(dmg_tb_pkg::FIRST_EDGE / 10.0);
    unknown_start = $countones({$isunknown(out_tvalid), $isunknown(out_tlast), $isunknown(irq),
                                $isunknown(apb_pslverr),
                                VARIANT_A && $isunknown(info_tready),
                                VARIANT_A && $isunknown(coded_tvalid),
                                VARIANT_A && $isunknown(coded_tlast)});
    $display("known check: before reset, %0d control outputs unknown (out valid %b last %b, irq %b, pslverr %b)",
             unknown_start, out_tvalid, out_tlast, irq, apb_pslverr);
  end

  // ---------------------------------------------------------------------------
  // Every cycle, sampled mid-cycle
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n === 1'b0) begin
      seen_reset = 1'b1;
      reset_cycles++;
      expect_value("out tvalid", out_tvalid, 1'b0);
      expect_value("irq", irq, 1'b0);
      expect_value("apb_pready", apb_pready, 1'b1);
      if (apb_psel === 1'b1 && apb_penable === 1'b1) begin
        reset_accesses++;
        expect_value("apb_pslverr", apb_pslverr, 1'b0);
      end
      if (VARIANT_A) begin
        expect_value("s_info_tready", info_tready, 1'b0);
        expect_value("m_coded_tvalid", coded_tvalid, 1'b0);
      end
    end else if (rst_n !== 1'b1) begin
      fault("rst_n", rst_n, "the testbench drives it 0 or 1");
    end else if (seen_reset) begin
      release_cycles++;
      expect_known("out tvalid", out_tvalid);
      expect_known("out tlast", out_tlast);
      expect_known("irq", irq);
      expect_known("apb_pready", apb_pready);
      expect_known("apb_pslverr", apb_pslverr);
      if (VARIANT_A) begin
        expect_known("s_info_tready", info_tready);
        expect_known("m_coded_tvalid", coded_tvalid);
        expect_known("m_coded_tlast", coded_tlast);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  final begin
    $display("known check: %0d access phases in reset", reset_accesses);
    $display("known outputs: %0d unknown at start, %0d cycles in reset and %0d after release checked, %0d wrong",
             unknown_start, reset_cycles, release_cycles, faults);
  end

endmodule
