package line_rx_pkg;

  localparam int N_CHAN = 32;
  localparam int MSG_BYTES = 32;
  localparam int MSG_MAX = 45;
  localparam int CELL_BYTES = 64;
  localparam int LATENCY = 6;

  // drop causes
  localparam int C_NONE = 0;
  localparam int C_MAC = 1;
  localparam int C_KEEP = 2;
  localparam int C_LENGTH = 3;
  localparam int C_PROTO = 4;
  localparam int C_IP_CSUM = 5;
  localparam int C_UDP_CSUM = 6;
  localparam int C_NO_MAP = 7;
  localparam int C_CHAN = 8;
  localparam int C_HEADER = 9;
  localparam int C_MSG = 10;
  localparam int C_NO_CELL = 11;

  typedef byte unsigned bytes_t[$];

  // corruption kinds, each aimed at one cause
  typedef enum int {
    K_NONE,
    K_MAC,
    K_KEEP_MID,
    K_KEEP_LAST,
    K_SHORT,
    K_LONG,
    K_TRUNC,
    K_PAD,
    K_TOTLEN_SMALL,
    K_ULEN,
    K_ETYPE,
    K_INNER_TAG,
    K_IP_VER,
    K_IHL,
    K_MF,
    K_FRAG_OFS,
    K_PROTO,
    K_IP_CSUM,
    K_UDP_CSUM,
    K_UDP_CSUM_ZERO,
    K_MAP_IP,
    K_MAP_PORT,
    K_MAP_OFF,
    K_CHAN,
    K_HDR_VER,
    K_HDR_COUNT,
    K_MSG_TYPE,
    K_MSG_LEN,
    K_MSG_STATUS,
    K_COUNT
  } kind_t;

  function automatic int kind_cause(kind_t kind);
    case (kind)
      K_NONE: return C_NONE;
      K_MAC: return C_MAC;
      K_KEEP_MID, K_KEEP_LAST: return C_KEEP;
      K_SHORT, K_LONG, K_TRUNC, K_PAD, K_TOTLEN_SMALL, K_ULEN: return C_LENGTH;
      K_ETYPE, K_INNER_TAG, K_IP_VER, K_IHL, K_MF, K_FRAG_OFS, K_PROTO: return C_PROTO;
      K_IP_CSUM: return C_IP_CSUM;
      K_UDP_CSUM, K_UDP_CSUM_ZERO: return C_UDP_CSUM;
      K_MAP_IP, K_MAP_PORT, K_MAP_OFF: return C_NO_MAP;
      K_CHAN: return C_CHAN;
      K_HDR_VER, K_HDR_COUNT: return C_HEADER;
      default: return C_MSG;
    endcase
  endfunction

  function automatic int rand_int(int lo, int hi);
    return $urandom_range(hi, lo);
  endfunction

  // one's-complement sum of big-endian words, folded, not inverted
  function automatic bit [15:0] ones_sum(bytes_t b, int start, int n, bit [31:0] seed);
    bit [31:0] sum;
    sum = seed;
    for (int i = 0; i < n; i += 2) begin
      sum += {b[start+i], (i + 1 < n) ? b[start+i+1] : 8'h00};
      sum = (sum & 32'hffff) + (sum >> 16);
    end
    while (sum >> 16 != 0) sum = (sum & 32'hffff) + (sum >> 16);
    return sum[15:0];
  endfunction

  // channel map of one line
  class rx_map;
    bit [31:0] group[N_CHAN];
    bit [15:0] port[N_CHAN];
    bit en[N_CHAN];

    function void randomize_map(bit with_duplicate);
      for (int c = 0; c < N_CHAN; c++) begin
        group[c] = {8'd239, 8'(rand_int(0, 255)), 8'(rand_int(0, 255)), 8'(c)};
        port[c] = 16'(rand_int(1024, 65535));
        en[c] = (rand_int(0, 7) != 0);
      end
      en[0]  = 1;
      en[5]  = 0;
      en[31] = 1;
      if (with_duplicate) begin
        // the same group and port on two enabled entries: the lower entry maps
        group[20] = group[9];
        port[20] = port[9];
        en[9] = 1;
        en[20] = 1;
      end
    endfunction

    function int lookup(bit [31:0] ip, bit [15:0] p);
      for (int c = 0; c < N_CHAN; c++) begin
        if (en[c] && group[c] == ip && port[c] == p) return c;
      end
      return -1;
    endfunction

    function int pick_enabled();
      int c;
      do c = rand_int(0, N_CHAN - 1); while (!en[c] || lookup(group[c], port[c]) != c);
      return c;
    endfunction
  endclass

  // frame on the wire: beats with keep and error flags
  class rx_wire;
    bit [63:0] data[$];
    bit [7:0] keep[$];
    bit user[$];

    function void from_bytes(bytes_t b);
      int n;
      data.delete();
      keep.delete();
      user.delete();
      n = (b.size() + 7) / 8;
      for (int i = 0; i < n; i++) begin
        bit [63:0] d;
        bit [ 7:0] kp;
        d  = {$urandom(), $urandom()};
        kp = 8'h00;
        for (int j = 0; j < 8; j++) begin
          if (8 * i + j < b.size()) begin
            d[8*j+:8] = b[8*i+j];
            kp[j] = 1'b1;
          end
        end
        data.push_back(d);
        keep.push_back(kp);
        user.push_back(1'b0);
      end
    endfunction
  endclass

  // expected outcome of one frame
  class rx_result;
    int cause;
    int chan;
    bit [31:0] sess;
    bit [63:0] seq;
    int mcnt;
    bytes_t msgs;
  endclass

  // reference model: judges the beats exactly as the receiver sees them
  class rx_model;
    static function int keep_bytes(bit [7:0] kp);
      case (kp)
        8'h01:   return 1;
        8'h03:   return 2;
        8'h07:   return 3;
        8'h0f:   return 4;
        8'h1f:   return 5;
        8'h3f:   return 6;
        8'h7f:   return 7;
        8'hff:   return 8;
        default: return 0;
      endcase
    endfunction

    static function rx_result judge(rx_wire w, rx_map map);
      rx_result r = new();
      bytes_t   b;
      int n, len, l2, totlen, ulen, count, chan;
      bit vlan;
      bit [31:0] dst_ip;
      bit [15:0] dport;
      bit [31:0] seed;
      n = w.data.size();
      r.cause = C_NONE;

      foreach (w.user[i]) if (w.user[i]) r.cause = C_MAC;
      if (r.cause != C_NONE) return r;

      for (int i = 0; i < n - 1; i++) if (w.keep[i] != 8'hff) r.cause = C_KEEP;
      if (keep_bytes(w.keep[n-1]) == 0) r.cause = C_KEEP;
      if (r.cause != C_NONE) return r;

      len = 8 * (n - 1) + keep_bytes(w.keep[n-1]);
      for (int i = 0; i < len; i++) b.push_back(w.data[i/8][8*(i%8)+:8]);
      if (len < 60) begin
        r.cause = C_LENGTH;
        return r;
      end
      vlan = (b[12] == 8'h81 && b[13] == 8'h00);
      l2 = vlan ? 18 : 14;
      totlen = {b[l2+2], b[l2+3]};
      ulen = {b[l2+24], b[l2+25]};
      if (len > (vlan ? 1518 : 1514) || totlen < 28 || len < l2 + totlen ||
          (len > l2 + totlen && len != 60 && !(vlan && len == 64)) || ulen != totlen - 20) begin
        r.cause = C_LENGTH;
        return r;
      end

      if ({b[l2-2], b[l2-1]} != 16'h0800 || b[l2][7:4] != 4 || b[l2][3:0] != 5 ||
          b[l2+6][5] || {b[l2+6][4:0], b[l2+7]} != 0 || b[l2+9] != 17) begin
        r.cause = C_PROTO;
        return r;
      end

      if (ones_sum(b, l2, 20, 0) != 16'hffff) begin
        r.cause = C_IP_CSUM;
        return r;
      end

      seed = 32'(ones_sum(b, l2 + 12, 8, 0)) + 17 + ulen;
      if ({b[l2+26], b[l2+27]} == 0 || ones_sum(b, l2 + 20, ulen, seed) != 16'hffff) begin
        r.cause = C_UDP_CSUM;
        return r;
      end

      dst_ip = {b[l2+16], b[l2+17], b[l2+18], b[l2+19]};
      dport  = {b[l2+22], b[l2+23]};
      chan   = map.lookup(dst_ip, dport);
      if (chan < 0) begin
        r.cause = C_NO_MAP;
        return r;
      end
      if (b[l2+29] != chan) begin
        r.cause = C_CHAN;
        return r;
      end

      count = {b[l2+31], b[l2+30]};
      if (b[l2+28] != 1 || ulen - 8 != 16 + 32 * count) begin
        r.cause = C_HEADER;
        return r;
      end

      for (int i = 0; i < count; i++) begin
        int m = l2 + 44 + 32 * i;
        if (b[m] < 1 || b[m] > 4 || b[m+1] != 32 || (b[m] <= 3 && b[m+4] > 1))
          r.cause = C_MSG;
      end
      if (r.cause != C_NONE) return r;

      r.chan = chan;
      r.mcnt = count;
      for (int i = 0; i < 4; i++) r.sess[8*i+:8] = b[l2+32+i];
      for (int i = 0; i < 8; i++) r.seq[8*i+:8] = b[l2+36+i];
      for (int i = 0; i < 32 * count; i++) r.msgs.push_back(b[l2+44+i]);
      return r;
    endfunction
  endclass

  // frame generator: Ethernet, optional 802.1Q, IPv4, UDP, feed packet, and every corruption
  class rx_gen;
    rx_map map;
    kind_t kind;
    bit vlan;
    int nmsg;
    int extra;
    int pad;
    int cut;
    int chan;
    bit [31:0] sess;
    bit [63:0] seq;

    function new(rx_map m);
      map = m;
    endfunction

    function bytes_t message(int force_type);
      bytes_t m;
      byte unsigned t;
      t = (force_type > 0) ? byte'(force_type) : byte'(rand_int(1, 4));
      for (int i = 0; i < MSG_BYTES; i++) m.push_back(byte'($urandom()));
      m[0] = t;
      m[1] = MSG_BYTES;
      if (t <= 3) m[4] = byte'(rand_int(0, 1));
      return m;
    endfunction

    // build one frame of the given kind; extra adds udp payload bytes, pad adds bytes after it
    function rx_wire build(kind_t k, bit tag, int messages, int extra_bytes = 0, int pad_bytes = 0,
                           bit min_pad = 1);
      bytes_t f, ip, udp, pay;
      bit [31:0] src_ip, dst_ip;
      bit [15:0] sport, dport, totlen, ulen, frag, csum, count;
      byte unsigned ver, hchan, proto, ipb0;
      bit [15:0] etype;
      int l2, mi;
      bit [31:0] seed;
      rx_wire w = new();

      kind = k;
      vlan = tag;
      nmsg = messages;
      extra = extra_bytes;
      pad = pad_bytes;
      chan = map.pick_enabled();
      sess = $urandom();
      seq = {$urandom(), $urandom()};
      dst_ip = map.group[chan];
      dport = map.port[chan];
      src_ip = {8'd10, 8'(rand_int(0, 255)), 8'(rand_int(0, 255)), 8'(rand_int(1, 254))};
      sport = 16'(rand_int(1, 65535));
      ver = 1;
      hchan = byte'(chan);
      count = 16'(messages);
      etype = 16'h0800;
      ipb0 = 8'h45;
      proto = 17;
      frag = (rand_int(0, 1) != 0) ? 16'h4000 : 16'h0000;

      case (k)
        K_ETYPE: etype = (rand_int(0, 1) != 0) ? 16'h86dd : 16'h0806;
        K_INNER_TAG: begin
          vlan  = 1;
          etype = 16'h8100;
        end
        K_IP_VER: ipb0 = 8'h65;
        K_IHL: ipb0 = byte'(8'h40 | 8'(rand_int(6, 15)));
        K_MF: frag = 16'h2000;
        K_FRAG_OFS: frag = 16'(rand_int(1, 8191));
        K_PROTO: proto = byte'((rand_int(0, 1) != 0) ? 6 : 1);
        K_MAP_IP: dst_ip = dst_ip ^ 32'h0000_0100;
        K_MAP_PORT: dport = dport + 16'd1;
        K_MAP_OFF: begin
          int c;
          c = rand_int(0, N_CHAN - 1);
          while (map.en[c]) c = (c + 1) % N_CHAN;
          chan   = c;
          dst_ip = map.group[c];
          dport  = map.port[c];
          hchan  = byte'(c);
        end
        K_CHAN:
        hchan = (rand_int(0, 1) != 0) ? byte'((chan + rand_int(1, 31)) % 32) :
            byte'(rand_int(32, 255));
        K_HDR_VER: ver = byte'((rand_int(0, 1) != 0) ? 0 : rand_int(2, 255));
        K_HDR_COUNT:
        count = (rand_int(0, 2) == 0) ? 16'(rand_int(46, 65535)) :
            ((messages > 0 && rand_int(0, 1) != 0) ? count - 1 : count + 1);
        default: ;
      endcase
      if (k == K_MAP_IP || k == K_MAP_PORT) begin
        while (map.lookup(dst_ip, dport) >= 0) dport = dport + 16'd7;
      end

      if (k == K_LONG) begin
        extra_bytes = (vlan ? 1518 : 1514) - ((vlan ? 18 : 14) + 44 + 32 * messages) +
            rand_int(1, 24);
        extra = extra_bytes;
      end

      // feed packet
      pay.push_back(ver);
      pay.push_back(hchan);
      pay.push_back(count[7:0]);
      pay.push_back(count[15:8]);
      for (int i = 0; i < 4; i++) pay.push_back(sess[8*i+:8]);
      for (int i = 0; i < 8; i++) pay.push_back(seq[8*i+:8]);
      mi = rand_int(0, (messages > 0) ? messages - 1 : 0);
      for (int i = 0; i < messages; i++) begin
        bytes_t m;
        m = message((k == K_MSG_STATUS && i == mi) ? rand_int(1, 3) : 0);
        if (i == mi) begin
          if (k == K_MSG_TYPE) m[0] = byte'((rand_int(0, 1) != 0) ? 0 : rand_int(5, 255));
          if (k == K_MSG_LEN)
            m[1] = byte'((rand_int(0, 1) != 0) ? rand_int(0, 31) : rand_int(33, 255));
          if (k == K_MSG_STATUS) m[4] = byte'(rand_int(2, 255));
        end
        foreach (m[j]) pay.push_back(m[j]);
      end
      for (int i = 0; i < extra_bytes; i++) pay.push_back(byte'($urandom()));

      // udp
      ulen   = 16'(8 + pay.size());
      totlen = 16'(20 + ulen);
      if (k == K_TOTLEN_SMALL) totlen = 16'(rand_int(0, 27));
      if (k == K_ULEN)
        ulen = (rand_int(0, 1) != 0) ? ulen + 16'(rand_int(1, 40)) : ulen - 16'(rand_int(1, 8));
      udp.push_back(sport[15:8]);
      udp.push_back(sport[7:0]);
      udp.push_back(dport[15:8]);
      udp.push_back(dport[7:0]);
      udp.push_back(ulen[15:8]);
      udp.push_back(ulen[7:0]);
      udp.push_back(8'h00);
      udp.push_back(8'h00);
      foreach (pay[i]) udp.push_back(pay[i]);

      // ipv4
      ip.push_back(ipb0);
      ip.push_back(8'h00);
      ip.push_back(totlen[15:8]);
      ip.push_back(totlen[7:0]);
      ip.push_back(byte'($urandom()));
      ip.push_back(byte'($urandom()));
      ip.push_back(frag[15:8]);
      ip.push_back(frag[7:0]);
      ip.push_back(byte'(rand_int(1, 255)));
      ip.push_back(proto);
      ip.push_back(8'h00);
      ip.push_back(8'h00);
      for (int i = 3; i >= 0; i--) ip.push_back(src_ip[8*i+:8]);
      for (int i = 3; i >= 0; i--) ip.push_back(dst_ip[8*i+:8]);
      csum = ~ones_sum(ip, 0, 20, 0);
      if (k == K_IP_CSUM) csum = csum ^ 16'(rand_int(1, 65535));
      ip[10] = csum[15:8];
      ip[11] = csum[7:0];

      // udp checksum over the pseudo header
      seed   = 32'(ones_sum(ip, 12, 8, 0)) + 17 + 32'({udp[4], udp[5]});
      if (k == K_UDP_CSUM_ZERO && rand_int(0, 1) != 0) begin
        // pick the source port so that the sum is already complete: a zero field then sums right
        bit [15:0] rest;
        udp[0] = 8'h00;
        udp[1] = 8'h00;
        rest   = ~ones_sum(udp, 0, udp.size(), seed);
        udp[0] = rest[15:8];
        udp[1] = rest[7:0];
      end
      csum = ~ones_sum(udp, 0, udp.size(), seed);
      if (csum == 16'h0000) csum = 16'hffff;
      if (k == K_UDP_CSUM) csum = csum ^ 16'(rand_int(1, 65535));
      if (k == K_UDP_CSUM_ZERO) csum = 16'h0000;
      udp[6] = csum[15:8];
      udp[7] = csum[7:0];

      // ethernet
      for (int i = 0; i < 6; i++) f.push_back((i == 0) ? 8'h01 : byte'($urandom()));
      for (int i = 0; i < 6; i++) f.push_back(byte'($urandom()));
      if (vlan) begin
        f.push_back(8'h81);
        f.push_back(8'h00);
        f.push_back(byte'(rand_int(0, 15)));
        f.push_back(byte'($urandom()));
      end
      f.push_back(etype[15:8]);
      f.push_back(etype[7:0]);
      foreach (ip[i]) f.push_back(ip[i]);
      foreach (udp[i]) f.push_back(udp[i]);
      l2 = vlan ? 18 : 14;

      // the ip datagram ends here; short frames are padded to the minimum
      while (min_pad && f.size() < 60) f.push_back(8'h00);
      for (int i = 0; i < pad_bytes; i++) f.push_back(byte'($urandom()));

      case (k)
        K_SHORT: while (f.size() > 59 || (f.size() > 1 && rand_int(0, 3) != 0)) void'(f.pop_back());
        K_TRUNC: begin
          int n;
          n = rand_int(1, (f.size() > 61) ? f.size() - 61 : 1);
          if (f.size() - n < l2 + 28) n = 1;
          for (int i = 0; i < n; i++) void'(f.pop_back());
        end
        K_PAD: begin
          int n = rand_int(1, 9);
          if (f.size() + n == 60 || (vlan && f.size() + n == 64)) n++;
          for (int i = 0; i < n; i++) f.push_back(byte'($urandom()));
        end
        default: ;
      endcase

      w.from_bytes(f);
      case (k)
        K_MAC:   w.user[rand_int(0, w.user.size()-1)] = 1'b1;
        K_KEEP_MID: begin
          if (w.keep.size() > 1) begin
            int i = rand_int(0, w.keep.size() - 2);
            w.keep[i] = w.keep[i] & ~(8'h01 << rand_int(0, 7));
          end else begin
            w.keep[0] = 8'h05;
          end
        end
        K_KEEP_LAST: begin
          bit [7:0] kp;
          do kp = 8'($urandom()); while (rx_model::keep_bytes(kp) != 0);
          w.keep[w.keep.size()-1] = kp;
        end
        default: ;
      endcase
      return w;
    endfunction
  endclass

endpackage
