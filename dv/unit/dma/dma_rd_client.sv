// Read client for the DMA unit test: posts routed requests and checks every returned beat.
module dma_rd_client
  import kt_pkg::*;
#(
    parameter string NAME  = "chn",
    parameter int    DataW = KtChnDataW
) (
    input logic clk,
    input logic rst_n,
    kt_rd_if.client link,
    input logic [KtTags-1:0] abort
);

  localparam int BeatBytes = DataW / 8;
  localparam int MaxBeats = 256;
  localparam int AllBeats = -1;
  localparam int AnyCount = -2;

  typedef logic [KtAddrW-1:0] addr_t;

  typedef struct {
    addr_t        addr;
    int           beats;
    kt_rd_route_t route;
  } request_t;

  typedef struct {
    addr_t               addr;
    int                  beats;
    logic [5:0]          first;
    logic [MaxBeats-1:0] delivered;
    int                  count;
    int                  expect_count;  // beats that must arrive, AnyCount when not checked
    longint unsigned     last_cycle;
  } entry_t;

  // KNOBS
  int unsigned gap_pct = 0;  // cycles without a request offered

  // STATE
  request_t post_q[$];
  entry_t book[kt_rd_route_t];  // by route with beat zero
  longint unsigned cycle = 0;
  longint unsigned beats_seen = 0;
  longint unsigned first_beat_cycle = 0;
  longint unsigned last_beat_cycle = 0;
  longint unsigned abort_cycle[KtTags];
  logic [KtTags-1:0] abort_seen;

  function automatic logic [63:0] word_at(input addr_t addr);
    return {24'h5A5A5A, addr};
  endfunction

  function automatic logic [DataW-1:0] beat_at(input addr_t addr);
    logic [DataW-1:0] data;
    for (int w = 0; w < DataW / 64; w++) data[64*w+:64] = word_at(addr + addr_t'(8 * w));
    return data;
  endfunction

  function automatic kt_rd_route_t key_of(input kt_rd_route_t route);
    kt_rd_route_t key = route;
    key.beat = '0;
    return key;
  endfunction

  // Post a request with the number of beats it must deliver.
  function automatic void post(input addr_t addr, input int beats, input kt_rd_route_t route,
                               input int expect_count = AllBeats);
    kt_rd_route_t key = key_of(route);
    if (book.exists(key)) $fatal(1, "[%s] route posted twice", NAME);
    book[key] = '{
        addr: addr,
        beats: beats,
        first: route.beat,
        delivered: '0,
        count: 0,
        expect_count: (expect_count == AllBeats) ? beats : expect_count,
        last_cycle: 0
    };
    post_q.push_back('{addr: addr, beats: beats, route: route});
  endfunction

  function automatic bit all_done();
    if (post_q.size() != 0 || link.req_valid) return 0;
    foreach (book[key])
    if (book[key].expect_count != AnyCount && book[key].count < book[key].expect_count) return 0;
    return 1;
  endfunction

  // Every request must have delivered exactly its expected beats.
  function automatic void final_check();
    foreach (book[key])
    if (book[key].expect_count != AnyCount && book[key].count != book[key].expect_count)
      $fatal(
          1,
          "[%s] request at %h delivered %0d beats, expected %0d",
          NAME,
          book[key].addr,
          book[key].count,
          book[key].expect_count
      );
  endfunction

  function automatic int delivered_for_tag(input int tag);
    int beats = 0;
    foreach (book[key]) if (key.tag == KtTagW'(tag)) beats += book[key].count;
    return beats;
  endfunction

  function automatic void clear();
    book.delete();
    beats_seen = 0;
    first_beat_cycle = 0;
    last_beat_cycle = 0;
  endfunction

  // REQUEST DRIVER
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      link.req_valid <= 1'b0;
    end else begin
      bit taken;
      taken = link.req_valid && link.req_ready;
      if (taken) void'(post_q.pop_front());
      if (!link.req_valid || taken) begin
        if (post_q.size() != 0 && $urandom_range(99) >= gap_pct) begin
          link.req_valid <= 1'b1;
          link.req_addr  <= post_q[0].addr;
          link.req_beats <= KtBeatsW'(post_q[0].beats);
          link.req_route <= post_q[0].route;
        end else begin
          link.req_valid <= 1'b0;
        end
      end
    end
  end

  // ABORT EDGES
  always @(posedge clk) begin
    if (!rst_n) abort_seen <= '0;
    else
      for (int t = 0; t < KtTags; t++)
      if (abort[t] && !abort_seen[t]) begin
        abort_seen[t] <= 1'b1;
        abort_cycle[t] = cycle;
      end else if (!abort[t]) abort_seen[t] <= 1'b0;
  end

  // RESPONSE CHECK
  // Beats of one route can alias in the 6-bit beat field, so the data picks the beat.
  always @(posedge clk) begin
    if (rst_n && link.rsp_valid) begin
      automatic kt_rd_route_t key = key_of(link.rsp_route);
      automatic int match = -1;
      if (!book.exists(key))
        $fatal(
            1,
            "[%s] beat for a route never requested: tag %0d dst %0d tile %0d row %0d",
            NAME,
            key.tag,
            key.dst,
            key.tile,
            key.row
        );
      if (abort_seen[key.tag] && cycle > abort_cycle[key.tag] + 1)
        $fatal(1, "[%s] beat of aborted tag %0d delivered at cycle %0d", NAME, key.tag, cycle);
      for (int i = 0; i < book[key].beats && match < 0; i++)
      if (6'(int'(book[key].first) + i) == link.rsp_route.beat && !book[key].delivered[i] &&
            link.rsp_data == beat_at(
              book[key].addr + addr_t'(i * BeatBytes)
          ))
        match = i;
      if (match < 0)
        $fatal(
            1,
            "[%s] beat %0d of the request at %h is a repeat or does not match memory",
            NAME,
            link.rsp_route.beat,
            book[key].addr
        );
      book[key].delivered[match] = 1'b1;
      book[key].count++;
      book[key].last_cycle = cycle;
      if (book[key].expect_count != AnyCount && book[key].count > book[key].expect_count)
        $fatal(
            1,
            "[%s] request at %h delivered %0d beats, expected %0d",
            NAME,
            book[key].addr,
            book[key].count,
            book[key].expect_count
        );
      if (beats_seen == 0) first_beat_cycle = cycle;
      last_beat_cycle = cycle;
      beats_seen++;
    end
  end

endmodule
