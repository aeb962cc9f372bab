class mem_image;
  byte unsigned bytes[longint unsigned];
  int unsigned  fill_seed;

  function new(int unsigned seed = 32'h5eed_0001);
    fill_seed = seed;
  endfunction

  // bytes never written read as a hash of their address, so padding that
  // leaks into a result shows up as a mismatch
  function byte unsigned background(longint unsigned addr);
    longint unsigned x;
    x = addr ^ {32'h0, fill_seed};
    x = x ^ (x >> 33);
    x = x * 64'hff51_afd7_ed55_8ccd;
    x = x ^ (x >> 29);
    return x[7:0];
  endfunction

  function byte unsigned get(longint unsigned addr);
    if (bytes.exists(addr)) return bytes[addr];
    return background(addr);
  endfunction

  function void set(longint unsigned addr, byte unsigned value);
    bytes[addr] = value;
  endfunction

  function bit [31:0] get32(longint unsigned addr);
    return {get(addr + 3), get(addr + 2), get(addr + 1), get(addr)};
  endfunction

  function void set32(longint unsigned addr, bit [31:0] value);
    for (int i = 0; i < 4; i++) set(addr + i, value[8*i+:8]);
  endfunction

  function bit [255:0] get_beat(longint unsigned addr);
    bit [255:0] beat;
    for (int i = 0; i < 32; i++) beat[8*i+:8] = get(addr + i);
    return beat;
  endfunction

  function void fill_random(longint unsigned addr, longint unsigned count);
    for (longint unsigned i = 0; i < count; i++) set(addr + i, 8'($urandom));
  endfunction

  function void fill_value(longint unsigned addr, longint unsigned count, byte unsigned value);
    for (longint unsigned i = 0; i < count; i++) set(addr + i, value);
  endfunction
endclass
