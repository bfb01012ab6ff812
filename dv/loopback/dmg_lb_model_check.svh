// =============================================================================
// dmg_lb_model_check.svh : one codec top against its own reference model
// =============================================================================

// The model takes every input of its top and predicts the next cycle.
class dmg_lb_model_check;
  string                            side;
  bit                               variant_a;
  virtual dmg_ctl_if                ctl;
  virtual dmg_line_if #(LANES)      line;
  virtual dmg_apb_if                apb;
  virtual dmg_out_if #(SOFT_WIDTH)  soft_out;
  virtual dmg_out_if #(HARD_LANES)  hard_out;
  virtual dmg_info_if #(INFO_LANES) info;
  virtual dmg_coded_if #(LANES)     coded;
  dmg_model                         model;

  // Expectation for the running cycle
  bit                               primed;
  bit                               exp_valid;
  bit [SOFT_WIDTH-1:0]              exp_data;
  bit [3:0]                         exp_user;
  bit                               exp_last;
  bit                               exp_irq;
  bit                               exp_ready;
  bit                               exp_coded_valid;
  bit [LANES-1:0]                   exp_coded_data;
  bit [1:0]                         exp_coded_user;
  bit                               exp_coded_last;

  // Figures
  longint                           cycles;
  longint                           beats;
  longint                           accesses;
  longint                           coded_beats;
  longint                           idle_run;

  function new(string side, bit variant_a, virtual dmg_ctl_if ctl, virtual dmg_line_if #(LANES) line,
               virtual dmg_apb_if apb, virtual dmg_out_if #(SOFT_WIDTH) soft_out,
               virtual dmg_out_if #(HARD_LANES) hard_out, virtual dmg_info_if #(INFO_LANES) info,
               virtual dmg_coded_if #(LANES) coded);
    this.side      = side;
    this.variant_a = variant_a;
    this.ctl       = ctl;
    this.line      = line;
    this.apb       = apb;
    this.soft_out      = soft_out;
    this.hard_out      = hard_out;
    this.info      = info;
    this.coded     = coded;
    model          = new(variant_a);
  endfunction

  // A variant A top cannot be checked by a model without the encoder
  task run();
    if (variant_a && !dmg_model::ENCODER_MODELLED)
      dmg_tb_log::fail($sformatf("%s: the model does not carry the encoder, so the top cannot be compared", side));
    forever begin
      @(negedge ctl.clk);
      step();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  function void step();
    bit                  rst_n = ctl.rst_n === 1'b1;
    logic                valid = variant_a ? hard_out.tvalid : soft_out.tvalid;
    logic [SOFT_WIDTH-1:0] data = variant_a ? SOFT_WIDTH'(hard_out.tdata) : soft_out.tdata;
    logic [3:0]          user  = variant_a ? hard_out.tuser : soft_out.tuser;
    logic                last  = variant_a ? hard_out.tlast : soft_out.tlast;
    bit                  ok    = 1;

    cycles++;
    if (!rst_n) begin
      if (valid !== 1'b0 || ctl.irq !== 1'b0) begin
        ok = 0;
        dmg_tb_log::fail($sformatf("%s in reset: decoder output valid %b irq %b, both must be low", side,
                                   valid, ctl.irq));
      end
      if (variant_a && (coded.tvalid !== 1'b0 || info.tready !== 1'b0)) begin
        ok = 0;
        dmg_tb_log::fail($sformatf("%s in reset: coded TVALID %b s_info_tready %b, both must be low", side,
                                   coded.tvalid, info.tready));
      end
    end else if (primed) begin
      if (valid !== exp_valid || (exp_valid && (user !== exp_user || last !== exp_last || data !== exp_data))) begin
        ok = 0;
        dmg_tb_log::fail($sformatf({"%s decoder output against the model: expected valid %0b user %4b last %0b ",
                                    "data %h, seen valid %b user %4b last %b data %h"}, side, exp_valid,
                                   exp_user, exp_last, exp_data, valid, user, last, data));
      end
      if (exp_valid) beats++;
      if (ctl.irq !== exp_irq) begin
        ok = 0;
        dmg_tb_log::fail($sformatf("%s irq %b, the model expects %0b", side, ctl.irq, exp_irq));
      end
      if (variant_a) begin
        if (info.tready !== exp_ready) begin
          ok = 0;
          dmg_tb_log::fail($sformatf("%s s_info_tready %b, the model expects %0b", side, info.tready,
                                     exp_ready));
        end
        if (coded.tvalid !== exp_coded_valid ||
            (exp_coded_valid && (coded.tdata !== exp_coded_data || coded.tuser !== exp_coded_user ||
                                 coded.tlast !== exp_coded_last))) begin
          ok = 0;
          dmg_tb_log::fail($sformatf({"%s coded beat against the model: expected valid %0b data %h user %b ",
                                      "last %0b, seen valid %b data %h user %b last %b"}, side,
                                     exp_coded_valid, exp_coded_data, exp_coded_user, exp_coded_last,
                                     coded.tvalid, coded.tdata, coded.tuser, coded.tlast));
        end
        if (exp_coded_valid) coded_beats++;
      end
    end

    // Model step with the inputs of this cycle
    model.tick(rst_n, line.tvalid === 1'b1, line.tdata, line.tuser, line.tlast === 1'b1,
               apb.psel === 1'b1, apb.penable === 1'b1, apb.pwrite === 1'b1, apb.paddr, apb.pwdata, apb.pstrb,
               variant_a && info.tvalid === 1'b1, info.tdata, info.tlast === 1'b1);

    // Read data of an access phase, due in this cycle
    if (apb.pready !== 1'b1) begin
      ok = 0;
      dmg_tb_log::fail($sformatf("%s PREADY %b, it is always high", side, apb.pready));
    end
    if (apb.psel === 1'b1 && apb.penable === 1'b1) begin
      accesses++;
      if (apb.prdata !== model.exp_prdata || apb.pslverr !== model.exp_pslverr) begin
        ok = 0;
        dmg_tb_log::fail($sformatf("%s APB %s 0x%03h: PRDATA 0x%h PSLVERR %b, the model expects 0x%08h PSLVERR %0b",
                                   side, apb.pwrite ? "write" : "read", apb.paddr, apb.prdata, apb.pslverr,
                                   model.exp_prdata, model.exp_pslverr));
      end
    end
    if (ok) dmg_tb_log::passed++;
    idle_run = (!rst_n || model.idle) ? idle_run + 1 : 0;

    // Expectation of the next cycle
    exp_valid       = variant_a ? model.exp_hard_valid : model.exp_soft_valid;
    exp_data        = variant_a ? SOFT_WIDTH'(model.exp_hard_data) : model.exp_soft_data;
    exp_user        = variant_a ? model.exp_hard_user : model.exp_soft_user;
    exp_last        = variant_a ? model.exp_hard_last : model.exp_soft_last;
    exp_irq         = model.exp_irq;
    exp_ready       = model.exp_info_ready;
    exp_coded_valid = model.exp_coded_valid;
    exp_coded_data  = model.exp_coded_data;
    exp_coded_user  = model.exp_coded_user;
    exp_coded_last  = model.exp_coded_last;
    primed          = 1;
  endfunction

  function string figures();
    return $sformatf("%s: %0d cycles, %0d decoder beats, %0d coded beats, %0d APB accesses compared with the model",
                     side, cycles, beats, coded_beats, accesses);
  endfunction
endclass
