// Transaction of the testbench

class bn_tlp;
  logic [HDR_W-1:0] hdr;
  byte unsigned payload[$];
  logic [2:0] bar;
  int unsigned serial;
  realtime t_enter;
  realtime t_leave;
  realtime t_release;
  int unsigned enter_cycle;
  int unsigned enter_stall;
  int unsigned p_index;

  // Receive channel chosen by a test, or -1 for the channel of the type
  int channel;

  static int unsigned next_serial = 0;

  function new();
    hdr = '0;
    bar = BAR_NONE;
    t_release = 0;
    p_index = 0;
    channel = -1;
    serial = next_serial;
    next_serial++;
  endfunction

  function bn_tlp copy();
    bn_tlp other;
    other = new();
    other.hdr = hdr;
    other.payload = payload;
    other.bar = bar;
    return other;
  endfunction

  // Header fields
  function bit is_cpl();
    return hdr_type(hdr) == TYPE_CPL || hdr_type(hdr) == TYPE_CPL_LK;
  endfunction

  function bit is_mem_write();
    return hdr_type(hdr) == TYPE_MEM && hdr_has_data(hdr) && hdr_fmt(hdr) != FMT_PREFIX;
  endfunction

  function bit is_mem_read();
    return hdr_type(hdr) == TYPE_MEM && !hdr_has_data(hdr) && hdr_fmt(hdr) != FMT_PREFIX;
  endfunction

  function bn_class_e cls();
    if (channel >= 0) return bn_class_e'(channel);
    if (is_cpl()) return CLS_CPL;
    if (hdr_type(hdr) [4:3] == TYPE_MSG_HI) return CLS_P;
    if (hdr_type(hdr) == TYPE_MEM && hdr_has_data(hdr)) return CLS_P;
    return CLS_NP;
  endfunction

  function int unsigned len_dw();
    return int'(hdr_len_dw(hdr));
  endfunction

  function int unsigned payload_dw();
    return payload.size() / 4;
  endfunction

  function int unsigned beats(int unsigned data_w);
    if (payload.size() == 0) return 1;
    return beats_for_dw(payload_dw(), data_w);
  endfunction

  function logic [63:0] addr();
    return hdr_addr(hdr);
  endfunction

  // Set a header field
  function void set_req_id(logic [15:0] value);
    hdr = hdr_with_req_id(hdr, value);
  endfunction

  function void set_tag(logic [9:0] value);
    hdr = hdr_with_req_tag(hdr, value);
  endfunction

  function void set_attr(bit ido, bit ro);
    hdr[18] = ido;
    hdr[13] = ro;
  endfunction

  function void set_ep(bit value);
    hdr[14] = value;
  endfunction

  // Build a memory request from a byte address and size
  function void make_request(bit write, logic [63:0] address, int unsigned size,
                             logic [15:0] req_id, logic [9:0] tag, logic [2:0] bar_hit);
    int unsigned first_pad;
    int unsigned last_pad;
    int unsigned length;
    logic [3:0] first_be;
    logic [3:0] last_be;
    first_pad = int'(address[1:0]);
    if (size == 0) begin
      length   = 1;
      first_be = 4'h0;
      last_be  = 4'h0;
    end else begin
      last_pad = 3 - ((int'(address[1:0]) + size - 1) % 4);
      length   = (size + first_pad + last_pad) / 4;
      first_be = 4'(4'hf << first_pad);
      last_be  = 4'(4'hf >> last_pad);
      if (length == 1) begin
        first_be = first_be & last_be;
        last_be  = 4'h0;
      end
    end
    hdr = '0;
    hdr[31:29] = write ? FMT_3DW_D : FMT_3DW_ND;
    hdr[28:24] = TYPE_MEM;
    hdr[9:0] = 10'(length);
    hdr[35:32] = first_be;
    hdr[39:36] = last_be;
    hdr[63:48] = req_id;
    set_tag(tag);
    hdr = hdr_with_addr(hdr, {address[63:2], 2'b00});
    bar = bar_hit;
    payload.delete();
  endfunction

  // Fill the payload with a pattern seeded by a number
  function void fill(int unsigned seed);
    int unsigned count;
    count = len_dw() * 4;
    payload.delete();
    for (int unsigned i = 0; i < count; i++) begin
      payload.push_back(8'((seed * 131 + i * 7 + (i >> 8)) ^ (seed >> 3)));
    end
  endfunction

  function void fill_random();
    payload.delete();
    for (int unsigned i = 0; i < len_dw() * 4; i++) payload.push_back(8'($urandom()));
  endfunction

  function string describe();
    string text;
    if (is_cpl()) begin
      text = $sformatf(
          "Cpl%s st=%0d cid=%04x rid=%04x tag=%03x bc=%0d la=%02x len=%0d",
          hdr_has_data(
              hdr
          ) ? "D" : "",
          cpl_status(
              hdr
          ),
          cpl_completer_id(
              hdr
          ),
          cpl_req_id(
              hdr
          ),
          cpl_tag(
              hdr
          ),
          cpl_byte_count(
              hdr
          ),
          cpl_lower_addr(
              hdr
          ),
          hdr_has_data(
              hdr
          ) ? len_dw() : 0
      );
    end else begin
      text = $sformatf(
          "%s%s addr=%016x len=%0d be=%x/%x rid=%04x tag=%03x attr=%0d%0d ep=%0d",
          hdr_has_data(
              hdr
          ) ? "MWr" : "MRd",
          hdr_is_4dw(
              hdr
          ) ? "64" : "32",
          addr(),
          len_dw(),
          hdr_first_be(
              hdr
          ),
          hdr_last_be(
              hdr
          ),
          hdr_req_id(
              hdr
          ),
          hdr_req_tag(
              hdr
          ),
          hdr_ido(
              hdr
          ),
          hdr_ro(
              hdr
          ),
          hdr_ep(
              hdr
          )
      );
    end
    return $sformatf("#%0d %s hdr=%032x", serial, text, hdr);
  endfunction
endclass
