"""Walker stimulus and sequences"""

import os

from pyuvm import uvm_sequence

from bnv_types import ST_SUCCESS, WALK_CTX, XFER_REQ
from stream_agent import send
from walk_model import PAGE, SGL_BUCKET, SGL_DATA, SGL_LAST, SGL_SEGMENT, Command, expect_unit

NUM_SLOTS = 128
# Tags below the walker's TAGS parameter, which test_walk.py passes on
NUM_TAGS = int(os.environ.get("BNV_WALK_TAGS", "4096"))
NUM_LANES = int(os.environ.get("BNV_WALK_LANES", "8"))


class Layout:
    """Places PRP lists, SGL descriptors and data pages in host memory."""

    def __init__(self, rng, mem):
        self.rng, self.mem = rng, mem
        self.used_pages = set()

    def new_page(self):
        while True:
            page = self.rng.randrange(1, 1 << 36) << 12
            if page not in self.used_pages:
                self.used_pages.add(page)
                return page

    def build_prp(self, total, offset, list_offset=None):
        pages = (offset + total + PAGE - 1) // PAGE
        data_pages = [self.new_page() for _ in range(pages)]
        prp1 = data_pages[0] + offset
        if pages == 1:
            return prp1, self.rng.getrandbits(64), []
        if pages == 2:
            return prp1, data_pages[1], []
        if list_offset is None:
            list_offset = 8 * self.rng.randrange(512)
        cur = self.new_page() + list_offset
        prp2 = cur
        slots_left = (PAGE - list_offset) // 8
        remaining = pages - 1
        pointers, entries = [], []
        for page in data_pages[1:]:
            if slots_left == 1 and remaining > 1:
                nxt = self.new_page()
                self.mem.write_qword(cur, nxt)
                pointers.append(cur)
                cur, slots_left = nxt, PAGE // 8
            self.mem.write_qword(cur, page)
            entries.append(cur)
            cur += 8
            slots_left -= 1
            remaining -= 1
        return prp1, prp2, (entries, pointers)

    def write_desc(self, addr, kind, length, target):
        self.mem.write_qword(addr, target)
        self.mem.write_qword(addr + 8, (length & 0xFFFFFFFF) | (kind << 60))

    def build_sgl(self, total, c2h, max_list=4, short=0, odd=True, buckets=True):
        """Data blocks (and bit buckets on reads) covering total - short bytes."""
        left = total - min(short, total - 1)
        blocks = []
        while left > 0:
            length = min(left, self.rng.choice([1, 3, 17, 511, 513, 1000, 2049, 4095, 5000])
                         if odd else self.rng.choice([512, 1024, 4096]))
            kind = SGL_BUCKET if (buckets and c2h and self.rng.random() < 0.2) else SGL_DATA
            addr = self.rng.getrandbits(48) if odd else self.new_page()
            blocks.append((kind, length, addr))
            left -= length
        if len(blocks) == 1 and self.rng.random() < 0.5:
            kind, length, addr = blocks[0]
            return addr, (length | (kind << 60)), 0
        lists = []
        while blocks:
            take = self.rng.randint(1, max_list)
            lists.append(blocks[:take])
            blocks = blocks[take:]
        addrs = [self.new_page() + 16 * self.rng.randrange(200) for _ in lists]
        dptr1, dptr2 = self.write_sgl_lists(lists, addrs)
        return dptr1, dptr2, len(lists)

    def write_sgl_lists(self, lists, list_addrs):
        """Write descriptor lists chained by Segment and Last Segment descriptors.

        Each list is a sequence of (kind, length, address). Returns DPTR as (dptr1, dptr2).
        """
        for index, descs in enumerate(lists):
            addr = list_addrs[index]
            for kind, length, target in descs:
                self.write_desc(addr, kind, length, target)
                addr += 16
            if index + 1 < len(lists):
                kind = SGL_LAST if index + 2 == len(lists) else SGL_SEGMENT
                count = len(lists[index + 1]) + (0 if kind == SGL_LAST else 1)
                self.write_desc(addr, kind, 16 * count, list_addrs[index + 1])
        kind = SGL_LAST if len(lists) == 1 else SGL_SEGMENT
        count = len(lists[0]) + (0 if kind == SGL_LAST else 1)
        return list_addrs[0], (16 * count) | (kind << 60)

    def command(self, tag=None, nlb=None, lbads4k=None, host_meta=None, ext_lba=None, c2h=None,
                sgl=False, offset=None, list_offset=None, **sgl_args):
        rng = self.rng
        lbads4k = rng.random() < 0.3 if lbads4k is None else lbads4k
        host_meta = rng.random() < 0.4 if host_meta is None else host_meta
        ext_lba = rng.random() < 0.5 if ext_lba is None else ext_lba
        c2h = rng.random() < 0.5 if c2h is None else c2h
        if nlb is None:
            nlb = rng.randint(0, 3) if lbads4k else rng.randint(0, 40)
        tag = rng.randrange(NUM_TAGS) if tag is None else tag
        cmd = Command(tag, 1 if sgl else 0, 0, 0, rng.getrandbits(48) & ~3, lbads4k, host_meta,
                      ext_lba, nlb, c2h)
        if sgl:
            cmd.dptr1, cmd.dptr2, _ = self.build_sgl(cmd.total, c2h, **sgl_args)
        else:
            if offset is None:
                offset = 4 * rng.randrange(1024) if rng.random() < 0.7 else 0
            cmd.dptr1, cmd.dptr2, cmd.layout = self.build_prp(cmd.total, offset, list_offset)
        return cmd

    def sgl_command(self, tag, lengths, per_list, c2h=False, lbads4k=False, nlb=None):
        """SGL command of data blocks with the given lengths, per_list descriptors to a list."""
        total = sum(lengths)
        block = 4096 if lbads4k else 512
        nlb = total // block - 1 if nlb is None else nlb
        cmd = Command(tag, 1, 0, 0, 0, lbads4k, False, False, nlb, c2h)
        blocks = [(SGL_DATA, length, self.rng.getrandbits(48)) for length in lengths]
        lists = [blocks[i:i + per_list] for i in range(0, len(blocks), per_list)]
        addrs = [self.new_page() + 16 * self.rng.randrange(256 - per_list - 1) for _ in lists]
        cmd.dptr1, cmd.dptr2 = self.write_sgl_lists(lists, addrs)
        return cmd

    def scatter_command(self, tag, pieces, list_sizes, c2h, lbads4k=False, host_meta=False,
                        nlb=None):
        """SGL command over (kind, length) pieces at byte addresses, in lists of the given sizes."""
        total = sum(length for _, length in pieces)
        block = 4096 if lbads4k else 512
        nlb = total // block - 1 if nlb is None else nlb
        cmd = Command(tag, 1, 0, 0, self.rng.getrandbits(48) & ~3, lbads4k, host_meta, False, nlb,
                      c2h)
        blocks = [(kind, length, self.rng.getrandbits(48)) for kind, length in pieces]
        lists = []
        while blocks:
            take = self.rng.choice(list_sizes)
            lists.append(blocks[:take])
            blocks = blocks[take:]
        addrs = [self.new_page() + 16 * self.rng.randrange(256 - len(descs) - 1) for descs in lists]
        cmd.dptr1, cmd.dptr2 = self.write_sgl_lists(lists, addrs)
        return cmd

    def split(self, total, count, smallest=1):
        """Random lengths of at least smallest bytes that add up to total."""
        spare = total - count * smallest
        cuts = sorted(self.rng.randint(0, spare) for _ in range(count - 1))
        return [smallest + high - low for low, high in zip([0] + cuts, cuts + [spare])]

    def unique_tags(self, count):
        return self.rng.sample(range(NUM_TAGS), count)


def ctx_word(cmd):
    return WALK_CTX.pack(**cmd.ctx())


def xfer_word(cmd, slot, first_block, nblocks):
    return XFER_REQ.pack(tag=cmd.tag, slot=slot, c2h=int(cmd.c2h), first_block=first_block,
                         nblocks=nblocks)


async def send_unit(env, cmd, first_block, nblocks):
    """Request one unit on a free slot and return the event of its answer."""
    slot, done = await env.slots.alloc()
    await send(env.seqr("xfer"), xfer_word(cmd, slot, first_block, nblocks))
    return done


class CommandSeq(uvm_sequence):
    """Writes a command's context, then requests its units as the scheduler does.

    Units are requested back to back when pipelined, else each after the
    previous answer. The scheduler sends no unit after one that fails, so the
    reference model's status of each unit decides whether to go on.
    """

    def __init__(self, name="command", env=None, cmd=None, slba=0, pipelined=True, sent=None):
        super().__init__(name)
        self.env, self.cmd, self.slba, self.pipelined, self.sent = env, cmd, slba, pipelined, sent

    async def body(self):
        env, cmd = self.env, self.cmd
        if self.sent is None:
            (item,) = await send(env.seqr("ctx"), ctx_word(cmd))
            self.sent = item.accepted
        await self.sent.wait()
        prev_pages = set()
        waits = []
        for first_block, nblocks in cmd.units(self.slba):
            status, _, pages, _ = expect_unit(cmd, env.mem, first_block, nblocks, prev_pages,
                                              env.cfg.sgl_enabled)
            done = await send_unit(env, cmd, first_block, nblocks)
            waits.append(done)
            prev_pages = pages
            if status != ST_SUCCESS or not self.pipelined:
                await done.wait()
            if status != ST_SUCCESS:
                break
        for done in waits:
            await done.wait()


class UnitsAfterContextSeq(uvm_sequence):
    """Queues a command's units on random slots once its context is taken, unchecked."""

    def __init__(self, name="units_after_context", env=None, cmd=None, rng=None):
        super().__init__(name)
        self.env, self.cmd, self.rng = env, cmd, rng

    async def body(self):
        env, cmd = self.env, self.cmd
        (item,) = await send(env.seqr("ctx"), ctx_word(cmd))
        await item.accepted.wait()
        words = [xfer_word(cmd, self.rng.randrange(NUM_SLOTS), first_block, nblocks)
                 for first_block, nblocks in cmd.units()]
        await send(env.seqr("xfer"), *words)


async def ctx_sent(env, cmds):
    """Write the contexts of several commands and wait for the last one."""
    items = await send(env.seqr("ctx"), *[ctx_word(cmd) for cmd in cmds])
    await items[-1].accepted.wait()
