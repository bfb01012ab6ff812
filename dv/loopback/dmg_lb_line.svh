// =============================================================================
// dmg_lb_line.svh : line model from the coded output to the far line input
// =============================================================================

// The channel cases hold all-zero codewords, so a value that is zero or
// negative marks the frame as one with a wrong sign.
class dmg_lb_line;
  typedef struct {
    bit [LINE_WIDTH-1:0] data;
    bit [1:0]            user;
    bit                  last;
  } beat_t;

  virtual dmg_coded_if #(LANES) coded;
  virtual dmg_line_if #(LANES)  vif;
  virtual dmg_ctl_if            ctl;
  dmg_lb_monitor                monitor;
  dmg_tb_case                   noise;

  beat_t                        planned[longint];
  longint                       beats;

  function new(virtual dmg_coded_if #(LANES) coded, virtual dmg_line_if #(LANES) vif,
               virtual dmg_ctl_if ctl, dmg_lb_monitor monitor);
    this.coded   = coded;
    this.vif     = vif;
    this.ctl     = ctl;
    this.monitor = monitor;
  endfunction

  task run();
    forever begin
      @(negedge ctl.clk);
      monitor.step(now());
      sample(now());
      @(vif.drv_cb);
      drive(now());
    end
  endtask

  function void sample(longint cycle);
    dmg_lb_frame frame = monitor.current;
    beat_t       beat;
    byte         values[];

    if (coded.tvalid !== 1'b1) return;
    values = new[LANES];
    if (frame == null || frame.magnitude > 0 || noise == null) begin
      foreach (values[i]) values[i] = byte'(frame == null || frame.magnitude <= 0 ? 16 : frame.magnitude);
    end else begin
      noise.draw(LANES, values, 0);
      foreach (values[i]) if (values[i] <= 0) frame.clean = 0;
    end
    for (int i = 0; i < LANES; i++)
      beat.data[6 * i +: 6] = 6'(dmg_tb_stimulus::signed_value(values[i], coded.tdata[i] === 1'b1));
    beat.user = coded.tuser;
    beat.last = coded.tlast === 1'b1;
    planned[cycle + monitor.delay] = beat;
    beats++;
  endfunction

  // A recorded coded beat on the far line in the given cycle, at one magnitude
  function void replay_beat(longint cycle, bit [LANES-1:0] bits, bit [1:0] user, bit last, int magnitude);
    beat_t beat;
    for (int i = 0; i < LANES; i++)
      beat.data[6 * i +: 6] = 6'(dmg_tb_stimulus::signed_value(byte'(magnitude), bits[i]));
    beat.user = user;
    beat.last = last;
    if (planned.exists(cycle)) dmg_tb_log::fail($sformatf("two replayed beats in cycle %0d", cycle));
    planned[cycle] = beat;
    beats++;
  endfunction

  function void drive(longint cycle);
    if (planned.exists(cycle)) begin
      vif.drv_cb.tvalid <= 1'b1;
      vif.drv_cb.tdata  <= planned[cycle].data;
      vif.drv_cb.tuser  <= planned[cycle].user;
      vif.drv_cb.tlast  <= planned[cycle].last;
      planned.delete(cycle);
    end else begin
      vif.drv_cb.tvalid <= 1'b0;
      vif.drv_cb.tdata  <= LINE_WIDTH'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      vif.drv_cb.tuser  <= 2'($urandom_range(3));
      vif.drv_cb.tlast  <= 1'($urandom_range(1));
    end
  endfunction

  function bit quiet();
    return planned.size() == 0;
  endfunction
endclass
