`include "bmx_att_defs.vh"

module bmx_att_kv_vtrack (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // slot opened for a new block
    input wire                       open_valid,
    input wire [`BMX_ATT_SLOT_W-1:0] open_slot,

    // beats written into the ring
    input wire                         wr_valid,
    input wire [  `BMX_ATT_SLOT_W-1:0] wr_slot,
    input wire [`BMX_ATT_SLICES_W-1:0] wr_beat,
    input wire [`BMX_ATT_KV_FMT_W-1:0] wr_fmt,
    input wire [      `BMX_DATA_W-1:0] wr_data,

    // block exponents of one slice, one cycle after the read
    input  wire                         rd_valid,
    input  wire [  `BMX_ATT_SLOT_W-1:0] rd_slot,
    input  wire [`BMX_ATT_SLICES_W-1:0] rd_chunk,
    output wire [ `BMX_ATT_SLICE*8-1:0] rd_exp,

    output wire busy
);

  localparam DATA_W = `BMX_DATA_W;
  localparam SLOT_W = `BMX_ATT_SLOT_W;
  localparam GROUP_W = 3;
  localparam WORD_W = SLOT_W + GROUP_W;
  localparam WORDS = 1 << WORD_W;
  localparam GROUPS = 1 << GROUP_W;
  localparam HALF_W = DATA_W / 2;
  localparam BYTES = DATA_W / 8;
  localparam [1:0] FMT_E4M3 = `BMX_ATT_KV_E4M3;
  localparam [1:0] FMT_E5M2 = `BMX_ATT_KV_E5M2;

  // A word holds the exponents of 32 dimensions of a slot, one byte each. A
  // word that has not been written since its slot was opened reads as 1 in
  // every byte, which is the exponent of a block with no finite nonzero
  // element.
  localparam [DATA_W-1:0] WORD_NONE = {BYTES{8'd1}};

  // exponents of a beat placed in its word, 1 where the beat has no element
  wire [DATA_W-1:0] exponents;

  bmx_att_kv_beat_exp u_beat_exp (
      .data     (wr_data),
      .fmt      (wr_fmt),
      .exponents(exponents)
  );

  wire wr_fp8 = (wr_fmt == FMT_E4M3) || (wr_fmt == FMT_E5M2);
  wire [WORD_W-1:0] wr_addr = {wr_slot, wr_fp8 ? wr_beat[GROUP_W-1:0] : wr_beat[GROUP_W:1]};
  wire [DATA_W-1:0] update = (wr_fp8 || !wr_beat[0]) ? exponents :
      {exponents[HALF_W-1:0], WORD_NONE[HALF_W-1:0]};

  // Two copies of the table, written alike. One serves the read-modify-write
  // of every beat in its arrival cycle, the other the slice reads, so the
  // tracking never waits and is done two cycles after the beat.
  wire [DATA_W-1:0] rmw_data;
  wire [DATA_W-1:0] fetch_data;
  reg [WORDS-1:0] written_reg;

  // read-modify-write stage
  reg m_valid_reg;
  reg [WORD_W-1:0] m_addr_reg;
  reg [DATA_W-1:0] m_update_reg;
  reg m_written_reg;
  reg last_valid_reg;
  reg [WORD_W-1:0] last_addr_reg;
  reg [DATA_W-1:0] last_data_reg;
  reg [DATA_W-1:0] merged;

  // a read returns the old word when it meets the write of the same word,
  // so that write is taken from the last-write register instead
  wire [DATA_W-1:0] old_word = (last_valid_reg && (last_addr_reg == m_addr_reg)) ? last_data_reg :
      (m_written_reg ? rmw_data : WORD_NONE);

  always @(*) begin : merge_logic
    integer j;
    for (j = 0; j < BYTES; j = j + 1) begin
      merged[8*j+:8] = (m_update_reg[8*j+:8] > old_word[8*j+:8]) ? m_update_reg[8*j+:8] :
          old_word[8*j+:8];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg    <= 1'b0;
      last_valid_reg <= 1'b0;
    end else begin
      m_valid_reg    <= wr_valid;
      last_valid_reg <= m_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (wr_valid) begin
      m_addr_reg    <= wr_addr;
      m_update_reg  <= update;
      m_written_reg <= written_reg[wr_addr];
    end
    if (m_valid_reg) begin
      last_addr_reg <= m_addr_reg;
      last_data_reg <= merged;
    end
  end

  bmx_ram_1r1w #(
      .WORDS (WORDS),
      .WIDTH (DATA_W),
      .ADDR_W(WORD_W)
  ) u_rmw_table (
      .clk    (clk),
      .wr_en  (m_valid_reg),
      .wr_addr(m_addr_reg),
      .wr_data(merged),
      .rd_en  (wr_valid),
      .rd_addr(wr_addr),
      .rd_data(rmw_data)
  );

  // words written since their slot was opened
  always @(posedge clk) begin : written_logic
    integer g;
    if (!rst_n || flush) begin
      written_reg <= {WORDS{1'b0}};
    end else begin
      if (m_valid_reg) begin
        written_reg[m_addr_reg] <= 1'b1;
      end
      if (open_valid) begin
        for (g = 0; g < GROUPS; g = g + 1) begin
          written_reg[{open_slot, g[GROUP_W-1:0]}] <= 1'b0;
        end
      end
    end
  end

  // the last slice's word is kept, so one dimension slice read over all
  // positions takes the table once
  reg cache_valid_reg;
  reg [WORD_W-1:0] cache_tag_reg;
  reg [DATA_W-1:0] cache_data_reg;

  wire [WORD_W-1:0] fetch_tag = {rd_slot, rd_chunk[GROUP_W:1]};
  wire cache_hit = cache_valid_reg && (cache_tag_reg == fetch_tag);
  wire fetch = rd_valid && !cache_hit;

  bmx_ram_1r1w #(
      .WORDS (WORDS),
      .WIDTH (DATA_W),
      .ADDR_W(WORD_W)
  ) u_read_table (
      .clk    (clk),
      .wr_en  (m_valid_reg),
      .wr_addr(m_addr_reg),
      .wr_data(merged),
      .rd_en  (fetch),
      .rd_addr(fetch_tag),
      .rd_data(fetch_data)
  );

  // slice read stage
  reg f_valid_reg;
  reg f_hit_reg;
  reg f_half_reg;
  reg f_written_reg;
  reg [WORD_W-1:0] f_addr_reg;

  wire [DATA_W-1:0] fetch_word = f_hit_reg ? cache_data_reg :
      ((last_valid_reg && (last_addr_reg == f_addr_reg)) ? last_data_reg :
      (f_written_reg ? fetch_data : WORD_NONE));

  always @(posedge clk) begin
    if (!rst_n) begin
      f_valid_reg <= 1'b0;
    end else begin
      f_valid_reg <= rd_valid;
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      f_hit_reg     <= cache_hit;
      f_half_reg    <= rd_chunk[0];
      f_written_reg <= written_reg[fetch_tag];
      f_addr_reg    <= fetch_tag;
    end
  end

  // A write of the cached word passes through to the cache, and wins over a
  // fill in the same cycle, which carries the older word.
  wire [WORD_W-1:0] cache_tag_next = fetch ? fetch_tag : cache_tag_reg;
  wire write_through = m_valid_reg && (m_addr_reg == cache_tag_next);
  wire cache_kill = open_valid && (open_slot == cache_tag_next[WORD_W-1-:SLOT_W]);

  always @(posedge clk) begin
    if (write_through) begin
      cache_data_reg <= merged;
    end else if (f_valid_reg && !f_hit_reg) begin
      cache_data_reg <= fetch_word;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cache_valid_reg <= 1'b0;
    end else begin
      cache_valid_reg <= (fetch || cache_valid_reg) && !cache_kill;
    end
  end

  always @(posedge clk) begin
    if (fetch) begin
      cache_tag_reg <= fetch_tag;
    end
  end

  assign rd_exp = f_half_reg ? fetch_word[DATA_W-1:HALF_W] : fetch_word[HALF_W-1:0];
  assign busy   = m_valid_reg;

endmodule
