// ============================================================================
// slot_source.svh : slot tags of the front-end unit testbenches
// ============================================================================
`ifndef SLOT_SOURCE_SVH
`define SLOT_SOURCE_SVH

class slot_source;

  int                     num_channels;
  bit                     started      [];
  bit [   `MTK_IDX_W-1:0] idx          [];
  bit [  `MTK_SIDX_W-1:0] sidx         [];
  bit [   `MTK_GEN_W-1:0] gen          [];
  bit [  `MTK_RATE_W-1:0] rate         [];
  bit [`MTK_DPHASE_W-1:0] dphase       [];
  bit                     track        [];

  function new(int channels);
    num_channels = channels;
    started      = new[channels];
    idx          = new[channels];
    sidx         = new[channels];
    gen          = new[channels];
    rate         = new[channels];
    dphase       = new[channels];
    track        = new[channels];
  endfunction

  static function int decimation(bit [`MTK_RATE_W-1:0] code);
    return (code == `MTK_RATE_9K6) ? 1 : (code == `MTK_RATE_4K8) ? 2 : 4;
  endfunction

  // Clear beat: DPHASE = D - 1 and DSTROBE, SIDX restarts, GEN advances
  function bit [`MTK_TAG_W-1:0] clear_beat(int ch, bit [`MTK_RATE_W-1:0] new_rate);
    if (started[ch]) begin
      idx[ch]++;
      gen[ch]++;
    end else begin
      idx[ch] = 0;
      gen[ch] = $urandom;
    end
    started[ch] = 1'b1;
    rate[ch]    = new_rate;
    sidx[ch]    = 0;
    dphase[ch]  = decimation(new_rate) - 1;
    track[ch]   = 1'b0;
    return make_tag(ch, 1'b1, 1'b0);
  endfunction

  // Ordinary beat; events take effect only on the last beat of a sample
  function bit [`MTK_TAG_W-1:0] next_beat(int ch, bit set_track, bit reacq);
    int d;
    d = decimation(rate[ch]);
    idx[ch]++;
    if (dphase[ch] == d - 1) begin
      dphase[ch] = 0;
      sidx[ch]++;
    end else begin
      dphase[ch]++;
    end
    if (dphase[ch] != d - 1) begin
      reacq = 1'b0;
    end else if (reacq) begin
      track[ch] = 1'b0;
    end else if (set_track) begin
      track[ch] = 1'b1;
    end
    return make_tag(ch, 1'b0, reacq);
  endfunction

  function bit [`MTK_TAG_W-1:0] make_tag(int ch, bit clr, bit reacq);
    bit [`MTK_TAG_W-1:0] tag;
    tag                   = '0;
    tag[`MTK_TAG_CH]      = ch;
    tag[`MTK_TAG_IDX]     = idx[ch];
    tag[`MTK_TAG_SIDX]    = sidx[ch];
    tag[`MTK_TAG_GEN]     = gen[ch];
    tag[`MTK_TAG_RATE]    = rate[ch];
    tag[`MTK_TAG_DPHASE]  = dphase[ch];
    tag[`MTK_TAG_CLR]     = clr;
    tag[`MTK_TAG_DISCARD] = clr && ($urandom_range(1) == 1);
    tag[`MTK_TAG_TRACK]   = track[ch];
    tag[`MTK_TAG_REACQ]   = reacq;
    tag[`MTK_TAG_CFGPEND] = $urandom_range(1);
    tag[`MTK_TAG_DSTROBE] = (dphase[ch] == decimation(rate[ch]) - 1);
    return tag;
  endfunction

endclass

`endif
