package csh_tb_timed_pkg;
  import csh_pkg::*;
  import csh_tb_pkg::*;

  // rows of Register access timing that the timed accesses use, as cycles after U
  typedef struct {
    int acts;
    int samples;
    int response;
  } reg_row_t;

  localparam reg_row_t ROW_BAND = '{acts: 2, samples: 1, response: 3};
  localparam reg_row_t ROW_MIT = '{acts: 2, samples: 1, response: 3};
  localparam reg_row_t ROW_ACQ = '{acts: 1, samples: 0, response: 2};

  function automatic longint count_of_cycle(longint c);
    return (c - round0_cycle) / longint'(SLOTS);
  endfunction

  function automatic int slot_of(longint c);
    return int'((c - round0_cycle) % longint'(SLOTS));
  endfunction

  function automatic longint cycle_at(longint count, int slot);
    return round0_cycle + count * longint'(SLOTS) + longint'(slot);
  endfunction

  // register accesses placed in a given cycle; between hold() and let_go() no other access
  // is in the register slave, so each access with its handshake in U - 2 launches in U - 1,
  // and the handshake and the first response cycle are checked against the row
  class csh_timed_host;
    csh_axil_master host;
    int             accesses;
    logic [1:0]     last_resp;

    function new(csh_axil_master h);
      host = h;
      accesses = 0;
    endfunction

    task automatic hold();
      host.lock.get(1);
      @(posedge host.vif.clk);
    endtask

    task automatic let_go();
      host.lock.put(1);
    endtask

    // a write whose new value acts from cycle acts_from by the row; with any_resp the
    // caller judges the response from last_resp
    task automatic write_acting(logic [19:0] addr, logic [31:0] data, longint acts_from, reg_row_t row,
                                string what, input logic [1:0] expect_resp = RESP_OKAY,
                                input bit any_resp = 1'b0);
      logic [31:0] unused;
      access(1'b1, addr, data, acts_from - row.acts, row, what, unused, expect_resp, any_resp);
    endtask

    // a read that samples its register in cycle sampled by the row
    task automatic read_sampling(logic [19:0] addr, longint sampled, reg_row_t row, string what,
                                 output logic [31:0] data);
      access(1'b0, addr, '0, sampled - row.samples, row, what, data, RESP_OKAY, 1'b0);
    endtask

    // A write acting from acts_from by its row, and a read presented from the cycle after
    // the write handshake. The read waits for the slave and launches in the cycle after the
    // write's response handshake, so with U the write's it samples its register in
    // U + response + 2 + samples by its own row, the first cycle that a read can sample
    // after the write.
    task automatic write_then_read(logic [19:0] waddr, logic [31:0] wdata, longint acts_from, reg_row_t wrow,
                                   logic [19:0] raddr, reg_row_t rrow, string what, output logic [31:0] rdata);
      longint u;
      longint read_u;
      longint b_first;
      longint r_first;
      bit ar_done;
      int guard;
      rdata = '0;
      u = acts_from - wrow.acts;
      read_u = u + wrow.response + 2;
      if (cycle > u - 3) begin
        fail($sformatf("%s: U in cycle %0d asked for in cycle %0d", what, u, cycle));
        return;
      end
      while (cycle < u - 3) @(posedge host.vif.clk);
      host.vif.awvalid <= 1'b1;
      host.vif.awaddr <= waddr;
      host.vif.wvalid <= 1'b1;
      host.vif.wdata <= wdata;
      host.vif.wstrb <= 4'hF;
      host.vif.bready <= 1'b1;
      host.vif.rready <= 1'b1;
      @(posedge host.vif.clk);
      check(host.vif.awready && host.vif.wready && cycle == u - 2,
            $sformatf("%s: write not accepted in cycle %0d", what, u - 2));
      host.vif.awvalid <= 1'b0;
      host.vif.wvalid <= 1'b0;
      host.vif.arvalid <= 1'b1;
      host.vif.araddr <= raddr;
      b_first = -1;
      r_first = -1;
      ar_done = 1'b0;
      guard = 0;
      while (r_first < 0) begin
        @(posedge host.vif.clk);
        if (!ar_done && host.vif.arvalid && host.vif.arready) begin
          ar_done = 1'b1;
          host.vif.arvalid <= 1'b0;
        end
        if (b_first < 0 && host.vif.bvalid) begin
          b_first = cycle;
          check(host.vif.bresp == RESP_OKAY, $sformatf("%s: write response %0d", what, host.vif.bresp));
        end
        if (host.vif.rvalid) begin
          r_first = cycle;
          rdata = host.vif.rdata;
          check(host.vif.rresp == RESP_OKAY, $sformatf("%s: read response %0d", what, host.vif.rresp));
        end
        if (++guard > 1000) $fatal(1, "%s: no response", what);
      end
      check(b_first == u + wrow.response, $sformatf("%s: write response from cycle %0d, expected U + %0d = %0d",
                                                    what, b_first, wrow.response, u + wrow.response));
      check(r_first == read_u + rrow.response,
            $sformatf("%s: read response from cycle %0d, expected %0d for U %0d of the read", what, r_first,
                      read_u + rrow.response, read_u));
      host.vif.bready <= 1'b0;
      host.vif.rready <= 1'b0;
      @(posedge host.vif.clk);
      accesses += 2;
    endtask

    task automatic access(bit write, logic [19:0] addr, logic [31:0] data, longint u, reg_row_t row,
                          string what, output logic [31:0] rdata, input logic [1:0] expect_resp,
                          input bit any_resp);
      bit taken;
      longint answer;
      int guard;
      rdata = '0;
      last_resp = 2'bxx;
      if (cycle > u - 3) begin
        fail($sformatf("%s: U in cycle %0d asked for in cycle %0d", what, u, cycle));
        return;
      end
      while (cycle < u - 3) @(posedge host.vif.clk);
      if (write) begin
        host.vif.awvalid <= 1'b1;
        host.vif.awaddr <= addr;
        host.vif.wvalid <= 1'b1;
        host.vif.wdata <= data;
        host.vif.wstrb <= 4'hF;
        host.vif.bready <= 1'b1;
      end else begin
        host.vif.arvalid <= 1'b1;
        host.vif.araddr <= addr;
        host.vif.rready <= 1'b1;
      end
      @(posedge host.vif.clk);
      taken = write ? (host.vif.awready && host.vif.wready) : host.vif.arready;
      check(taken && cycle == u - 2, $sformatf("%s: not accepted in cycle %0d", what, u - 2));
      guard = 0;
      while (!taken) begin
        @(posedge host.vif.clk);
        taken = write ? (host.vif.awready && host.vif.wready) : host.vif.arready;
        if (++guard > 1000) $fatal(1, "%s: never accepted", what);
      end
      host.vif.awvalid <= 1'b0;
      host.vif.wvalid <= 1'b0;
      host.vif.arvalid <= 1'b0;
      guard = 0;
      forever begin
        if (write ? host.vif.bvalid : host.vif.rvalid) break;
        @(posedge host.vif.clk);
        if (++guard > 1000) $fatal(1, "%s: no response", what);
      end
      // the response seen after the edge that ends its first cycle
      answer = cycle;
      last_resp = write ? host.vif.bresp : host.vif.rresp;
      if (!write) rdata = host.vif.rdata;
      if (!any_resp) check(last_resp == expect_resp, $sformatf("%s: response %0d", what, last_resp));
      check(answer == u + row.response, $sformatf("%s: response from cycle %0d, expected U + %0d = %0d",
                                                  what, answer, row.response, u + row.response));
      host.vif.bready <= 1'b0;
      host.vif.rready <= 1'b0;
      @(posedge host.vif.clk);
      accesses++;
    endtask
  endclass
endpackage
