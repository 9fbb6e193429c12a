// Sparse host memory

class tb_memory;
  string name;

  // Contents by 64-byte line, and bytes whose expected value is open
  line_t lines[addr_t];
  strobe_t unknown[addr_t];

  tb_error_range_t error_ranges[$];
  tb_slow_range_t slow_ranges[$];
  tb_landing_t landings[$];
  tb_read_record_t reads[$];

  function new(string name);
    this.name = name;
  endfunction

  function automatic line_t read_line(addr_t addr);
    addr_t index = addr >> LineShift;
    if (lines.exists(index)) begin
      return lines[index];
    end
    return '0;
  endfunction

  function automatic void write_line(addr_t addr, line_t data, strobe_t strobe);
    addr_t index = addr >> LineShift;
    line_t value = read_line(addr);
    for (int k = 0; k < LineBytes; k++) begin
      if (strobe[k]) begin
        value[8*k+:8] = data[8*k+:8];
      end
    end
    lines[index] = value;
    if (unknown.exists(index)) begin
      unknown[index] &= ~strobe;
    end
  endfunction

  function automatic byte unsigned read_byte(addr_t addr);
    line_t value = read_line(addr);
    return value[8*addr[5:0]+:8];
  endfunction

  function automatic void write_byte(addr_t addr, byte unsigned data);
    line_t   value = '0;
    strobe_t strobe = '0;
    value[8*addr[5:0]+:8] = data;
    strobe[addr[5:0]] = 1'b1;
    write_line({addr[63:6], 6'd0}, value, strobe);
  endfunction

  function automatic void read_bytes(addr_t addr, int unsigned count, ref byte unsigned data[]);
    data = new[count];
    for (int unsigned k = 0; k < count; k++) begin
      data[k] = read_byte(addr + k);
    end
  endfunction

  function automatic void write_bytes(addr_t addr, const ref byte unsigned data[]);
    foreach (data[k]) begin
      write_byte(addr + k, data[k]);
    end
  endfunction

  function automatic longint unsigned read_word(addr_t addr, int unsigned bytes);
    longint unsigned value = 0;
    for (int unsigned k = 0; k < bytes; k++) begin
      value |= longint'(read_byte(addr + k)) << (8 * k);
    end
    return value;
  endfunction

  function automatic void write_word(addr_t addr, longint unsigned value, int unsigned bytes);
    for (int unsigned k = 0; k < bytes; k++) begin
      write_byte(addr + k, byte'(value >> (8 * k)));
    end
  endfunction

  // Mark bytes whose final value the model cannot tell
  function automatic void mark_unknown(addr_t addr, addr_t count);
    for (addr_t a = addr; a < addr + count; a++) begin
      addr_t index = a >> LineShift;
      if (!lines.exists(index)) begin
        lines[index] = '0;
      end
      if (!unknown.exists(index)) begin
        unknown[index] = '0;
      end
      unknown[index][a[5:0]] = 1'b1;
    end
  endfunction

  function automatic bit is_unknown(addr_t addr);
    addr_t index = addr >> LineShift;
    return unknown.exists(index) && unknown[index][addr[5:0]];
  endfunction

  // Error ranges, as the IOMMU would fault them
  function automatic void add_error(addr_t base, addr_t count, axi_resp_t resp, bit on_read,
                                    bit on_write);
    tb_error_range_t range;
    range.base = base;
    range.limit = base + count;
    range.resp = resp;
    range.on_read = on_read;
    range.on_write = on_write;
    error_ranges.push_back(range);
  endfunction

  function automatic axi_resp_t access_error(addr_t addr, addr_t count, bit write);
    foreach (error_ranges[k]) begin
      if ((write ? error_ranges[k].on_write : error_ranges[k].on_read) &&
          addr < error_ranges[k].limit && error_ranges[k].base < addr + count) begin
        return error_ranges[k].resp;
      end
    end
    return AxiOkay;
  endfunction

  // Ranges with extra latency, drawn per burst
  function automatic void add_slow(addr_t base, addr_t count, int unsigned read_extra_min,
                                   int unsigned read_extra_max, int unsigned write_extra_min,
                                   int unsigned write_extra_max);
    tb_slow_range_t range;
    range.base = base;
    range.limit = base + count;
    range.read_extra_min = read_extra_min;
    range.read_extra_max = read_extra_max;
    range.write_extra_min = write_extra_min;
    range.write_extra_max = write_extra_max;
    slow_ranges.push_back(range);
  endfunction

  function automatic int unsigned extra_latency(addr_t addr, addr_t count, bit write);
    int unsigned extra = 0;
    foreach (slow_ranges[k]) begin
      if (addr < slow_ranges[k].limit && slow_ranges[k].base < addr + count) begin
        int unsigned drawn = write ? random_range(
            slow_ranges[k].write_extra_min, slow_ranges[k].write_extra_max
        ) : random_range(
            slow_ranges[k].read_extra_min, slow_ranges[k].read_extra_max
        );
        if (drawn > extra) extra = drawn;
      end
    end
    return extra;
  endfunction

  // Write landings, for the fence order check; returns the index of the record
  function automatic int record_landing(addr_t addr, strobe_t strobe, longint unsigned when,
                                        longint unsigned issued = 0);
    tb_landing_t landing;
    if (strobe == '0) begin
      return -1;
    end
    landing.line = addr >> LineShift;
    landing.strobe = strobe;
    landing.cycle = when;
    landing.issued = issued;
    landing.answered = 0;
    landings.push_back(landing);
    return landings.size() - 1;
  endfunction

  function automatic void record_answer(int index, longint unsigned when);
    if (index >= 0 && index < landings.size()) landings[index].answered = when;
  endfunction

  // Issue of the first and answer of the last write that landed in the byte range
  function automatic bit landing_handshakes(
      addr_t addr, addr_t count, output longint unsigned first_issued,
      output longint unsigned last_answered, output bit all_answered);
    bit found = 1'b0;
    addr_t first_line = addr >> LineShift;
    addr_t last_line = (addr + count - 1) >> LineShift;
    first_issued  = '1;
    last_answered = 0;
    all_answered  = 1'b1;
    foreach (landings[k]) begin
      if (landings[k].line >= first_line && landings[k].line <= last_line &&
          (landings[k].strobe & range_strobe(
              landings[k].line, addr, count
          )) != '0) begin
        found = 1'b1;
        if (landings[k].issued < first_issued) first_issued = landings[k].issued;
        if (landings[k].answered == 0) all_answered = 1'b0;
        if (landings[k].answered > last_answered) last_answered = landings[k].answered;
      end
    end
    return found;
  endfunction

  // Host reads, for tests that race a read against other traffic
  function automatic int record_read(addr_t addr, int unsigned beats, longint unsigned when);
    tb_read_record_t read;
    read.addr = addr;
    read.beats = beats;
    read.accepted = when;
    read.returned = 0;
    reads.push_back(read);
    return reads.size() - 1;
  endfunction

  function automatic void record_read_return(int index, longint unsigned when);
    if (index >= 0 && index < reads.size()) reads[index].returned = when;
  endfunction

  // Latest read that covers a line, or -1
  function automatic int last_read_of(addr_t addr);
    addr_t line = addr >> LineShift;
    for (int k = reads.size() - 1; k >= 0; k--) begin
      if (line >= (reads[k].addr >> LineShift) &&
          line < (reads[k].addr >> LineShift) + reads[k].beats) begin
        return k;
      end
    end
    return -1;
  endfunction

  // First and last landing of any write to the byte range
  function automatic bit landing_span(addr_t addr, addr_t count, output longint unsigned first,
                                      output longint unsigned last);
    bit found = 1'b0;
    addr_t first_line = addr >> LineShift;
    addr_t last_line = (addr + count - 1) >> LineShift;
    first = '1;
    last  = 0;
    foreach (landings[k]) begin
      if (landings[k].line >= first_line && landings[k].line <= last_line &&
          (landings[k].strobe & range_strobe(
              landings[k].line, addr, count
          )) != '0) begin
        found = 1'b1;
        if (landings[k].cycle < first) first = landings[k].cycle;
        if (landings[k].cycle > last) last = landings[k].cycle;
      end
    end
    return found;
  endfunction

  // Compare a byte range with another memory, skipping open bytes of this one
  function automatic int unsigned compare_range(tb_memory actual, addr_t addr, addr_t count,
                                                output string first_difference);
    int unsigned differences = 0;
    first_difference = "";
    for (addr_t a = addr; a < addr + count; a++) begin
      if (!is_unknown(a) && read_byte(a) != actual.read_byte(a)) begin
        if (differences == 0) begin
          first_difference = $sformatf(
              "%s 0x%0h: expected 0x%02h, found 0x%02h",
              actual.name,
              a,
              read_byte(
                  a
              ),
              actual.read_byte(
                  a
              )
          );
        end
        differences++;
      end
    end
    return differences;
  endfunction
endclass
