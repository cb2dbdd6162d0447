module tb_cr_reader;
  import tnd_pkg::*;
  import tnd_cr_pkg::*;

  localparam int N_RANDOM = 40;
  localparam int TIMEOUT_CYCLES = 200_000;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              start;
  logic [PAGE_W-1:0] head;
  logic [       3:0] n_pilots;
  logic [       7:0] remainder;
  buf_rd_req_t       rd;
  logic              rd_ready;
  buf_rd_rsp_t       rsp;
  chain_free_t       page_free;
  chain_word_t       word;
  logic              word_valid;
  logic              word_pop;
  logic              done;
  logic              sbe;
  logic              dbe;
  logic              link_dbe;
  logic              tmr_err;

  always #1 clk = ~clk;

  tnd_cr_reader u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (start),
      .i_head      (head),
      .i_n_pilots  (n_pilots),
      .i_remainder (remainder),
      .o_rd        (rd),
      .i_rd_ready  (rd_ready),
      .i_rd        (rsp),
      .o_page_free (page_free),
      .o_word      (word),
      .o_word_valid(word_valid),
      .i_word_pop  (word_pop),
      .o_done      (done),
      .o_sbe       (sbe),
      .o_dbe       (dbe),
      .o_link_dbe  (link_dbe),
      .o_tmr_err   (tmr_err)
  );

  typedef struct {
    logic link;
    int   addr;
    int   due;
  } req_t;

  typedef struct {
    int word;
    int first;
    int last;
  } word_t;

  int    errors = 0;
  int    cycle = 0;
  int    next_of[int];
  int    chain[$];
  int    index_of[int];
  int    link_reads[int];
  int    freed[int];
  int    n_link_reads;
  req_t  pending[$];
  word_t expected[$];

  task automatic fail(input string text);
    $display("FAIL %s", text);
    errors++;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // buffer: random acceptance, responses in order 2 to 8 cycles after the request; a word
  // response carries its own address, a link response the next page of the chain
  always @(posedge clk) begin
    req_t r;
    rsp <= '0;
    if (rst_n && rd.valid && rd_ready) begin
      r.link = rd.link;
      r.addr = int'(rd.addr);
      r.due  = cycle + int'($urandom_range(8, 2));
      if (pending.size() > 0 && pending[$].due > r.due) r.due = pending[$].due;
      pending.push_back(r);
      if (rd.link) begin
        if (!next_of.exists(r.addr)) fail($sformatf("link read of page %0d outside the chain", r.addr));
        link_reads[r.addr]++;
        n_link_reads++;
      end
    end
    if (pending.size() > 0 && pending[0].due <= cycle) begin
      r = pending.pop_front();
      rsp.valid <= 1'b1;
      if (r.link) rsp.next <= PAGE_W'(next_of[r.addr]);
      else rsp.data <= WORD_W'(r.addr);
    end
    rd_ready <= ($urandom_range(4, 0) != 0);
  end

  // every release walks its chain
  always @(posedge clk) begin
    int page;
    if (rst_n && page_free.valid) begin
      page = int'(page_free.head);
      forever begin
        freed[page]++;
        if (page == int'(page_free.tail)) break;
        if (!next_of.exists(page)) begin
          fail($sformatf("release runs past the chain at page %0d", page));
          break;
        end
        page = next_of[page];
      end
    end
  end

  // issue stage: takes words at random and checks them against the processing order
  always @(posedge clk) begin
    word_t want;
    int    addr;
    word_pop <= 1'b0;
    if (rst_n && word_valid && !word_pop && ($urandom_range(2, 0) != 0)) begin
      word_pop <= 1'b1;
      addr = int'(word.data[WORD_ADDR_W-1:0]);
      if (expected.size() == 0) begin
        fail($sformatf("word of address %0d not expected", addr));
      end else begin
        want = expected.pop_front();
        if (!index_of.exists(addr >> 1) || (2 * index_of[addr >> 1] + (addr & 1) != want.word)
            || (int'(word.first) != want.first) || (int'(word.last) != want.last))
          fail($sformatf("word of address %0d, entries %0d to %0d; expected chain word %0d, entries %0d to %0d",
                         addr, word.first, word.last, want.word, want.first, want.last));
      end
    end
  end

  always @(posedge clk) if (rst_n && tmr_err) fail("voter disagreement without an upset");

  // one burst on a chain of random pages; every page that holds an entry is freed once and
  // every link is read at most once, by whichever cursor reaches it first
  task automatic run_burst(input int pilots, input int rest);
    int pages[$];
    int entries;
    int used;
    int start_cycle;
    next_of.delete();
    chain.delete();
    index_of.delete();
    link_reads.delete();
    freed.delete();
    n_link_reads = 0;
    entries = 64 + 272 * pilots + rest;
    used = (entries + 63) / 64;
    for (int p = 0; p < N_PAGES; p++) pages.push_back(p);
    pages.shuffle();
    for (int k = 0; k < used + 2; k++) begin
      chain.push_back(pages[k]);
      index_of[pages[k]] = k;
    end
    for (int k = 0; k + 1 < chain.size(); k++) next_of[chain[k]] = chain[k+1];

    for (int s = 0; s < int'(seg_count(4'(pilots), 8'(rest))); s++) begin
      int first_pos;
      int last_pos;
      word_t w;
      first_pos = int'(seg_start(SEG_W'(s), 4'(pilots)));
      last_pos  = first_pos + int'(seg_length(SEG_W'(s), 4'(pilots), 8'(rest))) - 1;
      for (int n = first_pos / 32; n <= last_pos / 32; n++) begin
        w.word  = n;
        w.first = (n == first_pos / 32) ? first_pos % 32 : 0;
        w.last  = (n == last_pos / 32) ? last_pos % 32 : 31;
        expected.push_back(w);
      end
    end

    @(negedge clk);
    head      = PAGE_W'(chain[0]);
    n_pilots  = 4'(pilots);
    remainder = 8'(rest);
    start     = 1'b1;
    @(negedge clk);
    start = 1'b0;
    start_cycle = cycle;
    while (!done && cycle - start_cycle < TIMEOUT_CYCLES) @(negedge clk);
    if (!done) fail($sformatf("burst of %0d pilot blocks and %0d symbols did not end", pilots, rest));
    repeat (20) @(negedge clk);

    if (expected.size() != 0) fail($sformatf("%0d words not delivered", expected.size()));
    expected.delete();
    if (sbe || dbe || link_dbe) fail("error flags without an error");
    for (int k = 0; k < chain.size(); k++) begin
      int want;
      int got;
      want = (k < used) ? 1 : 0;
      got  = freed.exists(chain[k]) ? freed[chain[k]] : 0;
      if (got != want) fail($sformatf("page %0d of the chain freed %0d times, expected %0d", k, got, want));
      if (link_reads.exists(chain[k]) && (link_reads[chain[k]] > 1))
        fail($sformatf("link of page %0d of the chain read %0d times", k, link_reads[chain[k]]));
    end
    if (n_link_reads != used - 1)
      fail($sformatf("%0d link reads for %0d pages", n_link_reads, used));
    $display("%0d pilot blocks, %3d symbols after them: %2d pages, %2d link reads, %0d cycles", pilots,
             rest, used, n_link_reads, cycle - start_cycle);
  endtask

  initial begin
    start     = 1'b0;
    head      = '0;
    n_pilots  = '0;
    remainder = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    for (int p = 0; p <= 9; p++) begin
      run_burst(p, (p == 0) ? 1 : 0);
      run_burst(p, 255);
      run_burst(p, int'($urandom_range(254, 1)));
    end
    for (int k = 0; k < N_RANDOM; k++) run_burst(int'($urandom_range(9, 0)), int'($urandom_range(255, 1)));
    if (errors != 0) $fatal(1, $sformatf("%0d errors", errors));
    $display("PASS tb_cr_reader: %0d bursts, every link read once, every page freed once", 30 + N_RANDOM);
    $finish;
  end

endmodule
