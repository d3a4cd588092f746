// ============================================================================
// mtk_axis_source.svh : sample input source and stimulus player
// ============================================================================
class mtk_axis_source;

  localparam int MAX_CHANNELS = 128;

  virtual mtk_axis_in_if #(32, 7) vif;
  mtk_apb_driver               apb;
  mtk_reset_ctl                reset_ctl;
  mtk_scoreboard               scoreboard;

  longint                      beats_sent;
  longint                      reset_at  = -1;
  int                          reset_len = 8;

  // Configuration of the stimulus
  int                          next_config;
  longint                      config_beat[$];
  bit [15:0]                   config_addr[$];
  bit [31:0]                   config_data[$];

  function new(virtual mtk_axis_in_if #(32, 7) vif, mtk_apb_driver apb, mtk_reset_ctl reset_ctl,
               mtk_scoreboard scoreboard);
    this.vif        = vif;
    this.apb        = apb;
    this.reset_ctl  = reset_ctl;
    this.scoreboard = scoreboard;
  endfunction

  task idle(longint cycles);
    vif.source_cb.tvalid <= 1'b0;
    repeat (cycles) @(vif.source_cb);
  endtask

  // Presents one beat and returns at the edge that transfers it
  task send(bit [6:0] channel, bit [31:0] data);
    vif.source_cb.tdata  <= data;
    vif.source_cb.tuser  <= channel;
    vif.source_cb.tvalid <= 1'b1;
    do begin
      @(vif.source_cb);
    end while (!vif.source_cb.tready);
    vif.source_cb.tvalid <= 1'b0;
    beats_sent++;
  endtask

  // Back-to-back beats of one channel
  task burst(bit [6:0] channel, longint count, bit [31:0] data = 32'h0);
    repeat (count) begin
      send(channel, data);
    end
  endtask

  function void load_config(string path);
    int        fd;
    longint    beat;
    bit [31:0] addr;
    bit [31:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      mtk_report::fail(-1, {"configuration file ", path}, "readable", "missing");
      return;
    end
    while ($fscanf(fd, "%d %h %h", beat, addr, data) == 3) begin
      config_beat.push_back(beat);
      config_addr.push_back(addr[15:0]);
      config_data.push_back(data);
    end
    $fclose(fd);
  endfunction

  task apply_config(int index);
    apb.write_ok(config_addr[index], config_data[index]);
    scoreboard.note_config(config_addr[index], config_data[index]);
  endtask

  // Pulses reset before beat BEAT, then makes an APB access and transfers
  // that beat in the first cycle after reset ends.
  task reset_before(bit [6:0] channel, bit [31:0] data);
    bit [31:0] id;
    mtk_report::note($sformatf("source: reset before beat %0d", beats_sent));
    reset_ctl.pulse(reset_len);
    scoreboard.note_reset();
    fork
      begin
        if (next_config < config_beat.size() && config_beat[next_config] <= beats_sent) begin
          while (next_config < config_beat.size() && config_beat[next_config] <= beats_sent) begin
            apply_config(next_config);
            next_config++;
          end
        end else begin
          apb.read_ok(`MTK_REG_ID, id);
          mtk_report::check_value(-1, "ID in the first cycle after reset", `MTK_ID_VALUE, id);
        end
      end
      send(channel, data);
    join
  endtask

  task play(string stim_dir);
    int        fd;
    longint    gap;
    bit [31:0] user;
    bit [31:0] data;
    longint    spent;

    load_config({stim_dir, "/config.txt"});
    fd = $fopen({stim_dir, "/beats.hex"}, "r");
    if (fd == 0) begin
      mtk_report::fail(-1, {"beats file in ", stim_dir}, "readable", "missing");
      return;
    end
    @(vif.source_cb);
    next_config = 0;
    while ($fscanf(fd, "%d %h %h", gap, user, data) == 3) begin
      if (beats_sent == reset_at) begin
        reset_before(user[6:0], data);
        continue;
      end
      spent = 0;
      while (next_config < config_beat.size() && config_beat[next_config] <= beats_sent) begin
        apply_config(next_config);
        next_config++;
        spent += 2;
      end
      if (gap > spent) begin
        idle(gap - spent);
      end
      send(user[6:0], data);
    end
    $fclose(fd);
    while (next_config < config_beat.size()) begin
      apply_config(next_config);
      next_config++;
    end
    vif.source_cb.tvalid <= 1'b0;
    mtk_report::note($sformatf("source: %0d beats sent", beats_sent));
  endtask

endclass
