// od_axi_slave_tb_txn: one AXI4 transaction of the AXI slave unit test, with its progress.
//
// A read or a write burst as the master issues it (ID, address, AxLEN, AxSIZE, AxBURST and,
// for a write, the data and strobes of every beat), the 8-byte aligned range of bytes it may
// touch (used to keep concurrent reads and writes apart), the beats done so far and the
// cycles of its handshakes for the throughput measurements.
class od_axi_slave_tb_txn;
  bit              is_write;
  int unsigned     id;
  int unsigned     addr;
  int unsigned     len;
  int unsigned     size;
  int unsigned     burst;
  logic     [63:0] wdata      [$];
  logic     [ 7:0] wstrb      [$];
  int unsigned     range_lo;
  int unsigned     range_hi;
  int unsigned     beats_done;  // R beats received (read) or W beats sent (write)
  bit              addr_done;   // AR or AW handshake seen
  bit              done;        // last R beat or B received
  longint unsigned t_created;   // cycle the master queued it
  longint unsigned t_addr;      // cycle of the AR or AW handshake
  longint unsigned t_first;     // cycle of the first R or W beat handshake
  longint unsigned t_data_last; // cycle of the last R or W beat handshake
  longint unsigned t_last;      // cycle of the last R beat or of the B handshake

  function int unsigned beats();
    return len + 1;
  endfunction

  function string sprint();
    return $sformatf(
        "%s id=%0d addr=%08x len=%0d size=%0d burst=%0d",
        is_write ? "WR" : "RD",
        id,
        addr,
        len,
        size,
        burst
    );
  endfunction
endclass
