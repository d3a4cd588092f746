// ============================================================================
// mtk_reg_item.svh : random register access
// ============================================================================
typedef enum int {
  REG_CFG,
  REG_IRQ_ENABLE,
  REG_READ_ONLY,
  REG_COUNTER,
  REG_PENDING,
  REG_COMMAND,
  REG_UNMAPPED,
  REG_UNALIGNED
} mtk_reg_kind_e;

class mtk_reg_item;

  int                 num_channels;

  rand mtk_reg_kind_e kind;
  rand bit            write;
  rand int unsigned   channel;
  rand int unsigned   index;
  rand bit [31:0]     data;
  rand bit [3:0]      strb;
  rand bit [1:0]      misalign;

  bit [15:0]          addr;

  localparam bit [15:0] READ_ONLY[7] = '{
      `MTK_REG_ID,
      `MTK_REG_VERSION,
      `MTK_REG_PARAM,
      `MTK_REG_IRQ_STATUS,
      `MTK_REG_LEVELS,
      `MTK_REG_FRAMES_OUT,
      `MTK_REG_FRAMES_LOST
  };

  constraint c_kind {
    kind dist {
      REG_CFG        := 40,
      REG_IRQ_ENABLE := 10,
      REG_READ_ONLY  := 10,
      REG_COUNTER    := 10,
      REG_PENDING    := 8,
      REG_COMMAND    := 4,
      REG_UNMAPPED   := 10,
      REG_UNALIGNED  := 8
    };
  }

  constraint c_range {
    channel < num_channels;
    index < 8;
    misalign != 0;
    strb dist {4'hF := 6, 4'h0 := 1, [4'h1 : 4'hE] := 3};
  }

  // Keeps every channel disabled, so that no change is left pending. RATE 3
  // is sent only with its byte strobed, where the refusal is specified.
  constraint c_cfg {
    kind == REG_CFG -> data[0] == 1'b0;
    kind == REG_CFG && !strb[0] -> data[2:1] != 2'd3;
  }

  function new(int num_channels);
    this.num_channels = num_channels;
  endfunction

  function void post_randomize();
    bit [15:0] base;
    base = 16'(`MTK_REG_CH_BASE + channel * `MTK_REG_CH_STRIDE);
    case (kind)
      REG_CFG:        addr = base + `MTK_REG_CH_CFG;
      REG_IRQ_ENABLE: addr = `MTK_REG_IRQ_ENABLE;
      REG_READ_ONLY:  addr = (index == 7) ? base + `MTK_REG_CH_STATUS : READ_ONLY[index];
      REG_COUNTER:    addr = base + 16'(`MTK_REG_CH_CRC_CNT + 4 * (index % 3));
      REG_PENDING:    addr = 16'(`MTK_REG_FRAME_PEND + 4 * (index % 4) + 16 * (index / 4 % 3));
      REG_COMMAND:    addr = base + `MTK_REG_CH_CMD;
      REG_UNMAPPED:   addr = (index < 4) ? 16'(16'h0050 + 4 * index * 97) : (index < 6) ?
          base + 16'h0C + 16'(16 * (index - 4)) : 16'(`MTK_REG_CH_BASE +
                                                       num_channels * `MTK_REG_CH_STRIDE + 4 * index);
      REG_UNALIGNED:  addr = base + `MTK_REG_CH_CFG + misalign;
      default:        addr = 16'hFFFC;
    endcase
  endfunction

endclass
