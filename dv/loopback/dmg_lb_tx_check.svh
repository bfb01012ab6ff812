// =============================================================================
// dmg_lb_tx_check.svh : transmitter against its own reference model
// =============================================================================

// Feeds a variant A model every input of the transmitter and compares TREADY
// and every coded beat with it. Until the model carries the encoder
// (dmg_model::ENCODER_MODELLED), nothing is compared and the run says so.
class dmg_lb_tx_check;
  virtual dmg_ctl_if                ctl;
  virtual dmg_apb_if                apb;
  virtual dmg_info_if #(INFO_LANES) info;
  virtual dmg_coded_if #(LANES)     coded;
  dmg_model                         model;

  bit                               primed;
  bit                               exp_ready;
  bit                               exp_valid;
  bit [LANES-1:0]                   exp_data;
  bit [1:0]                         exp_user;
  bit                               exp_last;
  longint                           cycles;

  function new(virtual dmg_ctl_if ctl, virtual dmg_apb_if apb, virtual dmg_info_if #(INFO_LANES) info,
               virtual dmg_coded_if #(LANES) coded);
    this.ctl   = ctl;
    this.apb   = apb;
    this.info  = info;
    this.coded = coded;
    model      = new(1'b1);
  endfunction

  function bit active();
    return dmg_model::ENCODER_MODELLED;
  endfunction

  task run();
    if (!active()) begin
      dmg_tb_log::note("transmitter not compared with the model, which does not model the encoder yet");
      return;
    end
    forever begin
      @(negedge ctl.clk);
      step();
    end
  endtask

  function void step();
    bit rst_n = ctl.rst_n === 1'b1;

    if (rst_n && primed) begin
      cycles++;
      dmg_tb_log::check(info.tready === exp_ready,
                        $sformatf("s_info_tready %b, the model expects %0b", info.tready, exp_ready));
      if (coded.tvalid !== exp_valid ||
          (exp_valid && (coded.tdata !== exp_data || coded.tuser !== exp_user || coded.tlast !== exp_last)))
        dmg_tb_log::fail($sformatf({"coded beat against the model: expected valid %0b data %h user %b last %0b, ",
                                    "seen valid %b data %h user %b last %b"}, exp_valid, exp_data, exp_user,
                                   exp_last, coded.tvalid, coded.tdata, coded.tuser, coded.tlast));
      else dmg_tb_log::passed++;
    end

    // The transmitter's own line input is idle
    model.tick(rst_n, 1'b0, '0, '0, 1'b0,
               apb.psel === 1'b1, apb.penable === 1'b1, apb.pwrite === 1'b1, apb.paddr, apb.pwdata, apb.pstrb,
               info.tvalid === 1'b1, info.tdata, info.tlast === 1'b1);
    exp_ready = model.exp_info_ready;
    exp_valid = model.exp_coded_valid;
    exp_data  = model.exp_coded_data;
    exp_user  = model.exp_coded_user;
    exp_last  = model.exp_coded_last;
    primed    = rst_n;
  endfunction
endclass
