// Stream key order and named seeds shared by the sorter and finder testbenches.
package tb_stream_pkg;
  import tt_pkg::*;

  // Seeds are names, hashed into the generator state
  function automatic longint unsigned seed_hash(string name);
    longint unsigned hash;
    hash = 64'hcbf2_9ce4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      hash ^= 64'(name[i]);
      hash *= 64'h0000_0100_0000_01b3;
    end
    return hash == 0 ? 64'd1 : hash;
  endfunction

  // Subchannel, signed projected y, source, index; the offset keeps y signed
  function automatic longint entry_key(tt_entry_t entry);
    return (longint'(entry.sub) << 25) + ((longint'(entry.yproj) + longint'(8192)) << 9) +
        (longint'(entry.source) << 7) + longint'(entry.index);
  endfunction

  function automatic bit entry_before(tt_entry_t a, tt_entry_t b);
    return entry_key(a) < entry_key(b);
  endfunction

endpackage
