// Testbench types, register map constants and reference functions

package cj_tb_pkg;

  // REGISTER MAP
  `include "cj_tb_regs.svh"

  localparam longint POS_MOD = 157286400;

  // Per-link configuration as the testbench programs it
  class link_cfg;
    int        link;
    bit        ing_en = 1;
    bit        egr_en = 1;
    bit        timed = 0;
    bit        msb_first = 0;
    int        port_pri = 0;
    int        port_bak = 1;
    int        beat_bytes = 8;
    int        cwb = 4;
    int        nbf = 8;
    int        win = 64;
    int        lag = 2;
    int        pcm = 64;
    int        scm_max = 2048;
    int        etype = 'hAEFE;
    int        axc_pt = 'h02;
    bit [47:0] lmac;
    bit [47:0] pmac;
    int        delay = 4000;
    int        start_bfn = 0;
    int        start_hfn = 0;
    int        start_ns = 0;
    int        start_s = 0;
    bit [7:0]  sync[20];
    int        map_cls[256];
    int        map_y0[256];
    int        map_y1[256];
    bit        axc_en[32];
    int        axc_first[32];
    int        axc_nc[32];
    int        axc_phase[32];
    bit        flow_en[36];
    bit        flow_ts[36];
    int        flow_id[36];
    int        flow_seq[36];
    int        ring_base[36];
    int        khf[36];
    int        vbytes[36];
    int        ring_hf[36];
    int        seg_bytes[36];
    int        page_cap[36];        // 0 is no cap
    bit [47:0] fsa;
    bit [47:0] fmask = '1;
    int        fcm_rate = 'hFFFF;
    int        fcm_burst = 'hFFFF;
    int        axc_blk_log2[32];    // method 1 block, log2 of basic frames
    int        axc_nst[32];         // method 1 stuffing bits per block
    bit        axc_m3[32];
    int        axc_m3_bits[32];
    bit [255:0] axc_mask[32];
    bit        iq_keep[2400];
    int        iq_owner[2400];
    int        fcm_rate_egr = -1;     // -1 takes the ingress policer values
    int        fcm_burst_egr = -1;

    function new(int link_index);
      link = link_index;
      lmac = 48'h02_00_00_00_10_00 | link_index;
      pmac = lmac;
      foreach (sync[y]) sync[y] = (y == 0) ? 8'hBC : 8'h50;
      foreach (map_cls[x]) begin
        map_cls[x] = CLS_NONE;
        map_y0[x] = 0;
        map_y1[x] = 0;
      end
      foreach (axc_en[c]) begin
        axc_en[c] = 0;
        axc_first[c] = 0;
        axc_nc[c] = 0;
        axc_phase[c] = 0;
      end
      foreach (flow_en[f]) begin
        flow_en[f] = 0;
        flow_ts[f] = 0;
        flow_id[f] = f;
        flow_seq[f] = 0;
        ring_base[f] = 0;
        khf[f] = 1;
        vbytes[f] = 0;
        ring_hf[f] = 4;
        seg_bytes[f] = 1500;
        page_cap[f] = 0;
      end
      fsa = 48'h02_AA_00_00_00_00 | link_index;
    endfunction

    // Rings one after another from byte 0
    function void alloc_rings();
      int next = 0;
      for (int f = 0; f < 34; f++) begin
        int bytes = 0;
        if (!flow_en[f]) continue;
        if (f < 32) bytes = (win * axc_nc[f] + 7) / 8;
        else bytes = ring_hf[f] * vbytes[f];
        ring_base[f] = next;
        next += (bytes + 7) / 8 * 8;
      end
    endfunction

    // Bytes per hyperframe of one control class under the map
    function int class_bytes(int cls);
      int total = 0;
      for (int x = 0; x < 256; x++) if (map_cls[x] == cls) total += map_y1[x] - map_y0[x] + 1;
      return total;
    endfunction

    // Sync, HFN and BFN words plus slow C&M on one byte of four control words
    function void default_map();
      map_cls[0] = CLS_SYNC;
      map_y0[0] = 0;
      map_y1[0] = cwb - 1;
      map_cls[64] = CLS_HFN;
      map_cls[128] = CLS_BFN_LO;
      map_cls[192] = CLS_BFN_HI;
      for (int xs = 0; xs < 4; xs++) begin
        map_cls[1+64*xs] = CLS_SCM;
        map_y0[1+64*xs] = 0;
        map_y1[1+64*xs] = (cwb > 1) ? 1 : 0;
      end
    endfunction

    // IQ area bits of a basic frame
    function int iq_bits();
      return 15 * cwb * 8;
    endfunction

    // IQ bit ownership of this configuration
    function void build_iq_map();
      foreach (iq_keep[i]) iq_keep[i] = 1'b0;
      for (int a = 0; a < 32; a++) begin
        if (!axc_en[a]) continue;
        for (int i = 0; i < axc_nc[a]; i++) begin
          iq_keep[axc_first[a]+i] = 1'b1;
          iq_owner[axc_first[a]+i] = a;
        end
      end
    endfunction

    function bit has_stuffing();
      for (int a = 0; a < 32; a++) if (axc_en[a] && (axc_m3[a] || axc_nst[a] > 0)) return 1;
      return 0;
    endfunction

    // Bit i of container a in the basic frame rel frames after the grid origin
    function bit stuffing_bit(int a, longint rel, int i);
      if (axc_m3[a]) return axc_mask[a][rel%256] && i >= axc_nc[a] - axc_m3_bits[a];
      if (axc_nst[a] > 0) begin
        longint block = longint'(1) << axc_blk_log2[a];
        longint t = (rel % block) * axc_nc[a] + i;
        return t >= block * axc_nc[a] - axc_nst[a];
      end
      return 0;
    endfunction
  endclass

  // CRC-32 of IEEE 802.3 over a byte queue, returned as the FCS value
  function automatic bit [31:0] crc32(input byte unsigned data[$]);
    bit [31:0] crc = 32'hFFFFFFFF;
    foreach (data[i]) begin
      crc ^= {24'd0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB88320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  // FCS-16 register after a bit queue, bit 0 first
  function automatic bit [15:0] crc16_bits(input bit bits[$]);
    bit [15:0] crc = 16'hFFFF;
    foreach (bits[i]) crc = (crc[0] ^ bits[i]) ? ((crc >> 1) ^ 16'h8408) : (crc >> 1);
    return crc;
  endfunction

  function automatic longint pos_of(int bfn, int hfn, int x);
    return (longint'(bfn) * 150 + hfn) * 256 + x;
  endfunction

endpackage
