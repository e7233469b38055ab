// od_biu_tb_slave: random AXI4 slave of the bus interface unit test.
//
// Single-beat transactions on the memory slave_mem with the error map line_resp (an erroring
// write changes nothing; an erroring read returns random data). AR, AW and W ready are drawn
// each cycle with ready_pct_i percent. Each read gets a random latency up to max_lat_i; the R
// beat is chosen among the oldest ready read of each ID, so reads of different IDs complete
// out of order while each ID stays in order. Writes join AW and W in order, are applied to the
// memory at the join and answered on B, in order, after a random latency. Valid outputs are
// held until ready. With eager_i and max_lat_i = 0 the slave answers at full rate: R or B one
// cycle after the AR or AW/W handshake. Reset empties every queue.
module od_biu_tb_slave
  import od_biu_tb_pkg::*;
#(
  parameter type axi_req_t = logic,
  parameter type axi_resp_t = logic
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  // AXI4 slave side
  input  axi_req_t    axi_req_i,
  output axi_resp_t   axi_resp_o,
  // knobs
  input  int unsigned ready_pct_i,
  input  int unsigned max_lat_i,
  input  logic        eager_i       // no random gaps: every due response at once
);

  typedef struct {
    logic [1:0]      id;
    logic [31:0]     addr;
    longint unsigned due;
    longint unsigned seq;
  } rd_txn_t;

  typedef struct {
    logic [31:0] addr;
    logic [1:0]  id;
  } aw_txn_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strb;
  } w_txn_t;

  typedef struct {
    logic [1:0]      id;
    logic [1:0]      resp;
    longint unsigned due;
  } b_txn_t;

  rd_txn_t         rd_q[$];
  aw_txn_t         aw_q[$];
  w_txn_t          w_q[$];
  b_txn_t          b_q[$];
  longint unsigned cycle;
  longint unsigned ar_seq;

  function automatic longint unsigned latency();
    // mostly short, sometimes long, so that IDs overtake each other
    if ($urandom_range(99) < 20) return longint'($urandom_range(max_lat_i * 3));
    return longint'($urandom_range(max_lat_i));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      cycle <= 0;
      ar_seq = 0;
      axi_resp_o <= '0;
    end else begin
      cycle <= cycle + 1;
      // requests taken in this cycle
      if (axi_req_i.ar_valid && axi_resp_o.ar_ready) begin
        rd_q.push_back('{id: axi_req_i.ar.id, addr: axi_req_i.ar.addr, due: cycle + latency(),
                       seq: ar_seq});
        ar_seq++;
      end
      if (axi_req_i.aw_valid && axi_resp_o.aw_ready) begin
        aw_q.push_back('{addr: axi_req_i.aw.addr, id: axi_req_i.aw.id});
      end
      if (axi_req_i.w_valid && axi_resp_o.w_ready) begin
        w_q.push_back('{data: axi_req_i.w.data, strb: axi_req_i.w.strb});
      end
      axi_resp_o.ar_ready <= ($urandom_range(99) < ready_pct_i);
      axi_resp_o.aw_ready <= ($urandom_range(99) < ready_pct_i);
      axi_resp_o.w_ready <= ($urandom_range(99) < ready_pct_i);
      // write join: applied to the memory unless the line answers with an error
      if ((aw_q.size() != 0) && (w_q.size() != 0) && (eager_i || ($urandom_range(99) < 70))) begin
        aw_txn_t aw;
        w_txn_t  w;
        logic [1:0] resp;
        aw = aw_q.pop_front();
        w = w_q.pop_front();
        resp = line_resp(aw.addr);
        if (resp == RESP_OKAY) slave_mem.write_line(aw.addr, w.data, w.strb);
        b_q.push_back('{id: aw.id, resp: resp, due: cycle + latency()});
      end
      // B: in order
      if (!axi_resp_o.b_valid || axi_req_i.b_ready) begin
        axi_resp_o.b_valid <= 1'b0;
        if ((b_q.size() != 0) && (b_q[0].due <= cycle) && (eager_i || ($urandom_range(
                99
            ) < 80))) begin
          b_txn_t b;
          b = b_q.pop_front();
          axi_resp_o.b_valid <= 1'b1;
          axi_resp_o.b.id <= b.id;
          axi_resp_o.b.resp <= b.resp;
        end
      end
      // R: the oldest due read of a randomly chosen ID
      if (!axi_resp_o.r_valid || axi_req_i.r_ready) begin
        int heads[$];
        axi_resp_o.r_valid <= 1'b0;
        heads.delete();
        for (int id = 0; id < 4; id++) begin
          foreach (rd_q[i]) begin
            if (rd_q[i].id == 2'(id)) begin
              if (rd_q[i].due <= cycle) heads.push_back(i);
              break;
            end
          end
        end
        if ((heads.size() != 0) && (eager_i || ($urandom_range(99) < 85))) begin
          int      pick;
          rd_txn_t rd;
          logic [1:0] resp;
          pick = heads[$urandom_range(heads.size() - 1)];
          rd = rd_q[pick];
          if (pick != 0) cov_r_out_of_order++;
          rd_q.delete(pick);
          resp = line_resp(rd.addr);
          axi_resp_o.r_valid <= 1'b1;
          axi_resp_o.r.id <= rd.id;
          axi_resp_o.r.resp <= resp;
          axi_resp_o.r.last <= 1'b1;
          axi_resp_o.r.data <= (resp == RESP_OKAY) ? slave_mem.read_line(rd.addr) :
                               {$urandom(), $urandom()};
        end
      end
    end
  end

endmodule
