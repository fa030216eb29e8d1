"""Back-end, hint and cycle helpers"""

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi.stream import define_stream

BE_READ = 0
BE_WRITE = 1
BE_FLUSH = 2
BE_DEALLOC = 3
BE_ST_OK = 0
BE_ST_MEDIA = 1
BE_ST_INTERNAL = 2

BeReqBus, BeReqTransaction, BeReqSource, BeReqSink, BeReqMonitor = define_stream(
    "BeReq",
    signals=["valid", "ready", "op", "slot", "gen", "ns", "glba", "nblocks",
             "lbads4k", "meta8", "fua", "deac"])

BeWdataBus, BeWdataTransaction, BeWdataSource, BeWdataSink, BeWdataMonitor = define_stream(
    "BeWdata", signals=["valid", "ready", "data", "slot", "gen", "last", "poison"])

BeRdataBus, BeRdataTransaction, BeRdataSource, BeRdataSink, BeRdataMonitor = define_stream(
    "BeRdata", signals=["valid", "ready", "data", "slot", "gen", "last", "nodata"])

BeRspBus, BeRspTransaction, BeRspSource, BeRspSink, BeRspMonitor = define_stream(
    "BeRsp", signals=["valid", "ready", "slot", "gen", "status"])

HintBus, HintTransaction, HintSource, HintSink, HintMonitor = define_stream(
    "Hint", signals=["valid", "ready", "ns", "slba", "nlb", "cattr", "ad", "idr", "idw"])


class CycleCounter:
    """Count clock cycles since the start of the test."""

    def __init__(self, clock):
        self.clock = clock
        self.now = 0
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        edge = RisingEdge(self.clock)
        while True:
            await edge
            self.now += 1
