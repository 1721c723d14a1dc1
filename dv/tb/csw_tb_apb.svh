// APB4 master

class csw_apb_req;
  bit          write;
  logic [15:0] addr;
  logic [31:0] wdata;
  logic [31:0] rdata;
  bit          slverr;
  bit          done;
  longint      start_at;
  longint      start_cycle;
  longint      done_cycle;
endclass

class csw_apb;
  localparam int TIMEOUT = 64;

  csw_env     env;
  csw_apb_req q[$];
  csw_apb_req cur;
  int         phase;
  int         waited;
  apb_in_t    drive;

  function new(csw_env e);
    env = e;
    drive = '{default: '0};
  endfunction

  function csw_apb_req push(bit write, int addr, logic [31:0] wdata);
    csw_apb_req r = new();
    r.write = write;
    r.addr = addr[15:0];
    r.wdata = wdata;
    q.push_back(r);
    return r;
  endfunction

  function void abandon();
    q.delete();
    cur = null;
    phase = 0;
  endfunction

  function void sample(apb_out_t o, bit in_reset, longint cycle);
    if (in_reset && o.pready === 1'b1) begin
      csw_log::error("apb: pready high while the block is in reset");
    end
    if (phase == 2) begin
      if (o.pready === 1'b1) begin
        cur.rdata = o.prdata;
        cur.slverr = (o.pslverr === 1'b1);
        if ($isunknown(o.pslverr) || (!cur.write && $isunknown(o.prdata))) begin
          csw_log::error($sformatf("apb: unknown read data or error at %04h", cur.addr));
        end
        cur.done = 1'b1;
        cur.done_cycle = cycle;
        env.apb_done(cur, cycle);
        cur = null;
        phase = 0;
      end else begin
        waited++;
        if (waited > TIMEOUT && !in_reset) begin
          csw_log::error($sformatf("apb: no pready within %0d cycles at %04h", TIMEOUT, cur.addr));
          cur.done = 1'b1;
          cur = null;
          phase = 0;
        end
      end
    end
  endfunction

  function void plan(longint cycle);
    if (phase == 0 && q.size() != 0 && q[0].start_at <= cycle + 1) begin
      cur = q.pop_front();
      cur.start_cycle = cycle + 1;
      waited = 0;
      phase = 1;
      drive.psel = 1'b1;
      drive.penable = 1'b0;
      drive.pwrite = cur.write;
      drive.paddr = cur.addr;
      drive.pwdata = cur.write ? cur.wdata : 32'h0;
    end else if (phase == 1) begin
      phase = 2;
      drive.penable = 1'b1;
    end else if (phase == 0) begin
      drive.psel = 1'b0;
      drive.penable = 1'b0;
    end
  endfunction
endclass
