from cocotb.triggers import ReadOnly, RisingEdge

from vytb import svpack

N_ROWS = 64
EVENT_CLKS = 81


def tag(bcid, event_num, bank):
    return {"bcid": bcid, "event_num": event_num, "bank": bank}


def row_ctl(row, event_tag, valid=1):
    return {"valid": valid, "first": int(row == 0), "last": int(row == N_ROWS - 1), "row": row,
            "tag": event_tag}


class RowBench:
    """Drives scheduled input rows and compares every output row in its cycle.

    payload_ports and output_ports map port names to their packed types.
    Expected outputs are registered with each input row.
    """

    def __init__(self, dut, clk, payload_ports, output_ports, latency, log):
        self.dut = dut
        self.clk = clk
        self.pkg = svpack.package()
        self.ctl_t = self.pkg["row_ctl_t"]
        self.payload_ports = payload_ports      # {port name: packed type}
        self.output_ports = output_ports        # {port name: packed type}
        self.latency = latency
        self.log = log
        self.cycle = 0
        self.schedule = {}        # cycle -> (ctl dict, {port: value})
        self.expected = {}        # cycle -> (ctl dict, {port: expected}, compare function)
        self.idle_payload = {}    # port -> value driven between rows
        self.errors = 0
        self.rows_checked = 0
        self.in_reset = False
        self.hooks = []           # callables(cycle) run after the inputs are driven
        self.running = True
        self.observers = []       # callables(cycle) run in the read-only phase

    def error(self, text):
        self.errors += 1
        if self.errors <= 20:
            self.log.error(text)

    def add_row(self, cycle, ctl, payload, expect=None, compare=None):
        assert cycle not in self.schedule, f"two rows in cycle {cycle}"
        self.schedule[cycle] = (ctl, payload)
        self.expected[cycle + self.latency] = (ctl, expect, compare)

    def clear(self):
        """Rows not yet driven and rows in flight are lost at a reset."""
        self.schedule.clear()
        self.expected.clear()

    async def run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(self.clk)
            self.cycle += 1
            entry = self.schedule.pop(self.cycle, None)
            if entry is None:
                dut.row_ctl_i.value = 0
                for port in self.payload_ports:
                    getattr(dut, port).value = self.idle_payload.get(port, 0)
            else:
                ctl, payload = entry
                dut.row_ctl_i.value = self.ctl_t.pack(ctl)
                for port, typ in self.payload_ports.items():
                    getattr(dut, port).value = payload[port]
            for hook in self.hooks:
                hook(self.cycle)
            await ReadOnly()
            self.check_cycle()
            for observer in self.observers:
                observer(self.cycle)

    def check_cycle(self):
        dut = self.dut
        raw = dut.row_ctl_o.value
        if not raw.is_resolvable:
            if not self.in_reset:
                self.error(f"cycle {self.cycle}: row_ctl_o not known ({raw})")
            return
        ctl = self.ctl_t.unpack(int(raw))
        expect = self.expected.pop(self.cycle, None)
        if self.in_reset:
            if ctl["valid"]:
                self.error(f"cycle {self.cycle}: valid row during reset")
            return
        if expect is None:
            if ctl["valid"]:
                self.error(f"cycle {self.cycle}: unexpected output row {ctl}")
            return
        exp_ctl, exp_payload, compare = expect
        if ctl != exp_ctl:
            self.error(f"cycle {self.cycle}: row control {ctl}, expected {exp_ctl}")
            return
        self.rows_checked += 1
        if compare is not None:
            outputs = {}
            for port, typ in self.output_ports.items():
                value = getattr(dut, port).value
                if not value.is_resolvable:
                    self.error(f"cycle {self.cycle} row {ctl['row']}: {port} not known")
                    return
                outputs[port] = typ.unpack(int(value))
            for text in compare(ctl, outputs, exp_payload) or []:
                self.error(f"cycle {self.cycle} row {ctl['row']} event {ctl['tag']['event_num']}: {text}")


class TableMaster:
    """Requests on a tbl_req_t / tbl_rsp_t pair, one at a time, held until ack."""

    def __init__(self, clk, req, rsp, timeout=2000):
        pkg = svpack.package()
        self.clk = clk
        self.req = req
        self.rsp = rsp
        self.req_t = pkg["tbl_req_t"]
        self.rsp_t = pkg["tbl_rsp_t"]
        self.has_req = "req" in {name for name, _ in self.req_t.fields}
        self.timeout = timeout
        req.value = 0

    async def access(self, addr, write=False, wdata=0):
        fields = {"write": int(write), "addr": addr, "wdata": wdata}
        if self.has_req:
            fields["req"] = 1
        self.req.value = self.req_t.pack(fields)
        for _ in range(self.timeout):
            await RisingEdge(self.clk)
            await ReadOnly()
            value = self.rsp.value
            if value.is_resolvable:
                rsp = self.rsp_t.unpack(int(value))
                if rsp["ack"]:
                    await RisingEdge(self.clk)
                    self.req.value = 0
                    return rsp["rdata"]
        raise AssertionError(f"no ack for table address {addr:#x} in {self.timeout} cycles")

    async def write(self, addr, data):
        await self.access(addr, True, data)

    async def read(self, addr):
        return await self.access(addr)
