"""Packed struct layouts shared with rtl/pkg/bnv_pkg.sv."""


class Struct:
    """A packed struct given as (name, width) pairs, most significant first."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(w for _, w in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            assert 0 <= value < (1 << width), f"{name}={value:#x} does not fit {width} bits"
            word = (word << width) | value
        return word

    def unpack(self, word):
        out = {}
        for name, width in reversed(self.fields):
            out[name] = word & ((1 << width) - 1)
            word >>= width
        return out


STATUS_W = 13

PI_CTX = Struct(("slot", 7), ("mode", 2), ("pi_type", 2), ("lbads4k", 1), ("nblocks", 4),
                ("prchk", 3), ("reftag", 32), ("apptag", 16), ("appmask", 16), ("skip", 8))
BE_WBEAT = Struct(("slot", 7), ("gen", 4), ("data", 256), ("last", 1), ("poison", 1))
PI_RES = Struct(("slot", 7), ("status", STATUS_W))

WALK_CTX = Struct(("tag", 12), ("psdt", 2), ("dptr1", 64), ("dptr2", 64), ("mptr", 64),
                  ("lbads4k", 1), ("host_meta", 1), ("ext_lba", 1), ("nlb", 16), ("dsm", 1),
                  ("dsm_nr", 8))
XFER_REQ = Struct(("tag", 12), ("slot", 7), ("c2h", 1), ("first_block", 16), ("nblocks", 4))
XFER_ERR = Struct(("tag", 12), ("slot", 7), ("status", STATUS_W))
SEG = Struct(("c2h", 1), ("bucket", 1), ("addr", 64), ("len", 13), ("slot", 7), ("slot_off", 13),
             ("tag", 12), ("last", 1))
HOST_RD_REQ = Struct(("addr", 64), ("len", 10))
HOST_RD_BEAT = Struct(("data", 256), ("last", 1), ("err", 1))
CTRL = Struct(("enable", 1), ("stop", 1), ("clear", 1), ("shutdown", 1), ("flush", 1),
              ("ready", 1))

PI_PASS, PI_CHECK, PI_INSERT = 0, 1, 2


def status(sct, sc, dnr):
    """Pack status_t {dnr, more, sct, sc}."""
    return (dnr << 12) | (sct << 8) | sc


ST_SUCCESS = status(0, 0x00, 0)
ST_DATA_XFER_ERROR = status(0, 0x04, 0)
ST_INVALID_PRP_OFFSET = status(0, 0x13, 1)
ST_INVALID_SGL_DESC = status(0, 0x0D, 1)
ST_DATA_SGL_LEN = status(0, 0x0F, 1)
ST_SGL_TYPE = status(0, 0x11, 1)
ST_GUARD_ERROR = status(2, 0x82, 1)
ST_APPTAG_ERROR = status(2, 0x83, 1)
ST_REFTAG_ERROR = status(2, 0x84, 1)
