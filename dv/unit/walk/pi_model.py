"""Protection engine reference model"""

from bnv_types import (BE_WBEAT, PI_CHECK, PI_INSERT, ST_APPTAG_ERROR, ST_GUARD_ERROR,
                       ST_REFTAG_ERROR, ST_SUCCESS)

BEAT = 32
T10_POLY = 0x8BB7


def crc16_bitwise(data):
    crc = 0
    for byte in data:
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ T10_POLY) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
    return crc


# Build the byte table from the bitwise definition
CRC_TABLE = [crc16_bitwise(bytes([value])) for value in range(256)]


def crc16_t10dif(data):
    crc = 0
    for byte in data:
        crc = ((crc << 8) & 0xFFFF) ^ CRC_TABLE[(crc >> 8) ^ byte]
    return crc


def pi_bytes(guard, app, ref):
    return guard.to_bytes(2, "big") + app.to_bytes(2, "big") + ref.to_bytes(4, "big")


def expected_ref(ctx, index):
    if ctx["pi_type"] == 3:
        return ctx["reftag"]
    return (ctx["reftag"] + index) & 0xFFFFFFFF


def check_block(ctx, index, data, meta):
    """Status of one block in check mode."""
    guard = int.from_bytes(meta[0:2], "big")
    app = int.from_bytes(meta[2:4], "big")
    ref = int.from_bytes(meta[4:8], "big")
    if (ctx["skip"] >> index) & 1:
        return ST_SUCCESS
    if app == 0xFFFF and (ctx["pi_type"] != 3 or ref == 0xFFFFFFFF):
        return ST_SUCCESS
    if ctx["prchk"] & 4 and guard != crc16_t10dif(data):
        return ST_GUARD_ERROR
    if ctx["prchk"] & 2 and (app ^ ctx["apptag"]) & ctx["appmask"]:
        return ST_APPTAG_ERROR
    if ctx["prchk"] & 1 and ctx["pi_type"] != 3 and ref != expected_ref(ctx, index):
        return ST_REFTAG_ERROR
    return ST_SUCCESS


def expect_unit(ctx, words, poison_on_error):
    """Return (beats out, status) for a unit's context and input beat words."""
    beats = [BE_WBEAT.unpack(word) for word in words]
    mode = ctx["mode"]
    if mode not in (PI_CHECK, PI_INSERT) or (mode == PI_CHECK and ctx["pi_type"] == 0):
        return words, ST_SUCCESS
    block = 4096 if ctx["lbads4k"] else 512
    nblocks = ctx["nblocks"]
    raw = bytearray()
    for beat in beats:
        raw += beat["data"].to_bytes(BEAT, "little")
    data_bytes = nblocks * block
    meta_beats = 1 if ctx["lbads4k"] else (nblocks + 3) // 4
    if len(beats) != data_bytes // BEAT + meta_beats:
        raise ValueError(f"unit of {len(beats)} beats for {nblocks} blocks of {block} bytes")
    blocks = [bytes(raw[i * block:(i + 1) * block]) for i in range(nblocks)]

    # Check mode passes the beats and reports the first failing block
    if mode == PI_CHECK:
        status = ST_SUCCESS
        for index in range(nblocks):
            meta = raw[data_bytes + 8 * index:data_bytes + 8 * index + 8]
            status = check_block(ctx, index, blocks[index], meta)
            if status != ST_SUCCESS:
                break
        if status != ST_SUCCESS and poison_on_error:
            beats[-1]["poison"] = 1
        return [BE_WBEAT.pack(**beat) for beat in beats], status

    # Insert mode rebuilds the PI of every block
    for index in range(nblocks):
        offset = data_bytes + 8 * index
        raw[offset:offset + 8] = pi_bytes(crc16_t10dif(blocks[index]), ctx["apptag"],
                                          expected_ref(ctx, index))
    for index, beat in enumerate(beats):
        beat["data"] = int.from_bytes(raw[index * BEAT:(index + 1) * BEAT], "little")
    return [BE_WBEAT.pack(**beat) for beat in beats], ST_SUCCESS
