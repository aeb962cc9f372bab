// one paged K and V pool; the rows of up to four heads are interleaved in
// every token slot, as in the vLLM layout
class att_kv_cache;
  kv_format_e kv_format;
  bit [1:0] d_code;
  bit [2:0] p_code;
  int unsigned heads_in_page;
  longint unsigned k_pool;
  longint unsigned v_pool;
  bit [31:0] page_stride;
  bit [31:0] token_stride;
  int unsigned page_limit;
  bit page_used[int unsigned];
  bit row_filled[longint unsigned];

  function int unsigned page_size();
    return 16 << p_code;
  endfunction

  function int unsigned row_bytes();
    return (64 << d_code) * (kv_format == KV_BF16 ? 2 : 1);
  endfunction

  function longint unsigned base(bit is_v, int unsigned head);
    return (is_v ? v_pool : k_pool) + longint'(head) * row_bytes();
  endfunction
endclass

// the block table of one sequence of one KV head
class att_sequence;
  att_kv_cache cache;
  int unsigned head;
  bit [31:0] pages[$];
  longint unsigned table_base;

  function longint unsigned row_address(bit is_v, int unsigned position);
    return cache.base(is_v, head) + longint'(pages[position/cache.page_size()]) *
        cache.page_stride + longint'(position % cache.page_size()) * cache.token_stride;
  endfunction
endclass

class att_page_allocator;
  mem_image image;
  longint unsigned next_free;
  int unsigned pools_made;

  function new(mem_image image, longint unsigned start);
    this.image = image;
    next_free  = start;
  endfunction

  // regions never share a 32-byte beat, and each starts at a random beat
  // of its 4 KiB line so that rows cross line boundaries in every test
  function longint unsigned allocate(longint unsigned bytes, int unsigned align = 32);
    longint unsigned addr;
    addr = (next_free + 64 + 32 * $urandom_range(127)) & ~64'd31;
    if (align < 32) addr += align * $urandom_range(31 / align);
    next_free = addr + bytes + 64;
    return addr;
  endfunction

  // a pool spread over page_limit page numbers; far pools put page numbers
  // near 2^20 so that the page multiply sees wide operands
  function att_kv_cache new_cache(kv_format_e kv_format, bit [1:0] d_code, bit [2:0] p_code,
                                  int unsigned heads_in_page, int unsigned token_pad,
                                  int unsigned page_pad, int unsigned pages_needed,
                                  bit far = 0);
    att_kv_cache cache;
    longint unsigned window;
    cache = new();
    cache.kv_format = kv_format;
    cache.d_code = d_code;
    cache.p_code = p_code;
    cache.heads_in_page = heads_in_page;
    cache.token_stride = 32'(heads_in_page * cache.row_bytes() + 32 * token_pad);
    cache.page_stride = 32'(cache.page_size() * cache.token_stride + 32 * page_pad);
    cache.page_limit = 4 * pages_needed + 16;
    if (far && cache.page_stride <= 65536) cache.page_limit = 1 << 20;
    window = longint'(cache.page_limit) * cache.page_stride;
    cache.k_pool = allocate(window);
    cache.v_pool = allocate(window);
    pools_made++;
    return cache;
  endfunction

  function bit [31:0] free_page(att_kv_cache cache);
    bit [31:0] page;
    do page = $urandom_range(cache.page_limit - 1); while (cache.page_used.exists(page));
    cache.page_used[page] = 1;
    return page;
  endfunction

  // a sequence over the given positions, the first shared_pages of them taken
  // from another sequence of the same head
  function att_sequence new_sequence(att_kv_cache cache, int unsigned head,
                                     int unsigned positions, att_sequence share = null,
                                     int unsigned shared_pages = 0);
    att_sequence kv_sequence;
    int unsigned count;
    kv_sequence = new();
    kv_sequence.cache = cache;
    kv_sequence.head = head;
    count = (positions + cache.page_size() - 1) / cache.page_size();
    for (int unsigned i = 0; i < count; i++) begin
      if (share != null && i < shared_pages && i < share.pages.size())
        kv_sequence.pages.push_back(share.pages[i]);
      else kv_sequence.pages.push_back(free_page(cache));
    end
    kv_sequence.table_base = allocate(4 * count, 4);
    foreach (kv_sequence.pages[i]) image.set32(kv_sequence.table_base + 4 * i, kv_sequence.pages[i]);
    return kv_sequence;
  endfunction

  // more pages at the end of a sequence that grows
  function void extend(att_sequence kv_sequence, int unsigned positions);
    int unsigned count;
    count = (positions + kv_sequence.cache.page_size() - 1) / kv_sequence.cache.page_size();
    if (count <= kv_sequence.pages.size()) return;
    for (int unsigned i = kv_sequence.pages.size(); i < count; i++)
    kv_sequence.pages.push_back(free_page(kv_sequence.cache));
    kv_sequence.table_base = allocate(4 * count, 4);
    foreach (kv_sequence.pages[i])
    image.set32(kv_sequence.table_base + 4 * i, kv_sequence.pages[i]);
  endfunction
endclass
