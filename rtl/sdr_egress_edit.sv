// =============================================================================
// sdr_egress_edit.sv : tag edit decode and header beat patch
// =============================================================================

module sdr_egress_edit
  import sdr_pkg::*;
  import sdr_egress_pkg::*;
(
    input  logic         [SDR_ETYPE_W-1:0] rtag_etype_i,
    input  logic                           vlan_strip_i,
    // only the data, the first-beat flag and the editing metadata are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_rd_beat_t                   rd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [ SDR_BEAT_W-1:0] data_o,
    output eg_frame_t                      frame_o
);

  // Every frame keeps its bytes at their read positions, so that only the
  // first beat is touched here. Its header moves by the frame's shift onto
  // the bytes that the edit frees or takes, and the context reads the frame
  // from slot position shift onwards.

  localparam int unsigned BYTES = SDR_BEAT_BYTES;
  localparam int unsigned PATCH_BYTES = 22;

  // ===========================================================================
  // Edit decode
  // ===========================================================================

  logic strip;
  logic pop_tag;
  logic push_tag;
  logic rewrite;
  logic vlan_keep;
  eg_shift_e shift;
  logic [BYTES-1:0][7:0] beat;
  logic [SDR_RTAG_BYTES-1:0][7:0] rtag;

  assign beat = rd_i.data;
  assign strip = vlan_strip_i && rd_i.meta.edit.vlan_tagged;
  assign pop_tag = rd_i.meta.edit.rtag_pop && rd_i.meta.edit.rtag_present;
  assign push_tag = rd_i.meta.edit.rtag_push && !pop_tag;
  assign rewrite = rd_i.meta.edit.rtag_rewrite && rd_i.meta.edit.rtag_present && !pop_tag && !push_tag;
  assign vlan_keep = rd_i.meta.edit.vlan_tagged && !strip;

  // R-TAG in wire order, EtherType first
  assign rtag = {
    rd_i.meta.edit.seq[7:0],
    rd_i.meta.edit.seq[15:8],
    8'h00,
    8'h00,
    rtag_etype_i[7:0],
    rtag_etype_i[15:8]
  };

  always_comb begin
    case ({
      strip, pop_tag, push_tag
    })
      3'b100:  shift = EG_SHIFT_4;
      3'b010:  shift = EG_SHIFT_6;
      3'b110:  shift = EG_SHIFT_10;
      3'b001:  shift = EG_SHIFT_M6;
      3'b101:  shift = EG_SHIFT_M2;
      default: shift = EG_SHIFT_0;
    endcase
  end

  // ===========================================================================
  // Frame record
  // ===========================================================================

  always_comb begin
    frame_o = '0;
    frame_o.len_out = rd_i.meta.len
        - (strip ? SDR_LEN_W'(SDR_VLAN_TAG_BYTES) : '0)
        - (pop_tag ? SDR_LEN_W'(SDR_RTAG_BYTES) : '0)
        + (push_tag ? SDR_LEN_W'(SDR_RTAG_BYTES) : '0);
    frame_o.ts_req = rd_i.meta.ts_req;
    frame_o.cookie = rd_i.meta.cookie;

    // window offset 2 x (offset + 1) bytes, words before the first read
    case (shift)
      EG_SHIFT_4: begin
        frame_o.offset = 2'd1;
        frame_o.skip   = EG_WORD_W'(1);
      end
      EG_SHIFT_6: begin
        frame_o.offset = 2'd2;
        frame_o.skip   = EG_WORD_W'(1);
      end
      EG_SHIFT_10: begin
        frame_o.offset = 2'd0;
        frame_o.skip   = EG_WORD_W'(2);
      end
      EG_SHIFT_M2: begin
        frame_o.offset = 2'd2;
        frame_o.insert = 1'b1;
        frame_o.prefix[4] = beat[0];
        frame_o.prefix[5] = beat[1];
      end
      EG_SHIFT_M6: begin
        frame_o.offset = 2'd0;
        frame_o.insert = 1'b1;
        frame_o.prefix = beat[EG_PREFIX_BYTES-1:0];
      end
      default: begin
        frame_o.offset = 2'd3;
      end
    endcase
  end

  // ===========================================================================
  // Header beat patch
  // ===========================================================================

  always_comb begin
    int tag_at;
    int rtag_at;
    logic [BYTES-1:0][7:0] patched;

    // edited tag position, and where a kept R-TAG lies in the read beat
    tag_at  = vlan_keep ? 16 : 12;
    rtag_at = rd_i.meta.edit.vlan_tagged ? 16 : 12;
    patched = beat;
    for (int i = 0; i < int'(PATCH_BYTES); i++) begin
      case (shift)
        EG_SHIFT_4: begin
          if (i >= 4 && i < 16) patched[i] = beat[(i+BYTES-4)%BYTES];
        end
        EG_SHIFT_6: begin
          if (i >= 6 && i < 6 + tag_at) patched[i] = beat[(i+BYTES-6)%BYTES];
        end
        EG_SHIFT_10: begin
          if (i >= 10) patched[i] = beat[(i+BYTES-10)%BYTES];
        end
        EG_SHIFT_M2: begin
          if (i < 10) patched[i] = beat[i+2];
          else if (i < 16) patched[i] = rtag[(i+2)%SDR_RTAG_BYTES];
        end
        EG_SHIFT_M6: begin
          if (i < tag_at - 6) patched[i] = beat[i+6];
          else if (i < tag_at) patched[i] = rtag[(i-tag_at+12)%SDR_RTAG_BYTES];
        end
        default: ;
      endcase
      if (rewrite && i >= rtag_at + 4 && i < rtag_at + 6) begin
        patched[i] = rtag[(i-rtag_at+12)%SDR_RTAG_BYTES];
      end
    end
    data_o = rd_i.sof ? patched : rd_i.data;
  end

endmodule
