#!/usr/bin/env python3
import sys

import numpy as np

POLY = 0x82F63B78


def crc32c(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (POLY if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def position_hash(account, instrument):
    return crc32c(bytes([account & 0xFF, account >> 8, instrument & 0xFF, instrument >> 8]))


def index_hash(session, client_id):
    return crc32c(bytes([session]) + client_id.to_bytes(8, "little"))


class Store:
    def __init__(self, bits, ways):
        self.bits = bits
        self.ways = ways
        self.used = [dict(), dict()]

    def buckets(self, h):
        mask = (1 << self.bits) - 1
        return h & mask, (h >> self.bits) & mask

    def fill(self, table, bucket):
        return len(self.used[table].get(bucket, set()))

    def insert(self, h):
        b0, b1 = self.buckets(h)
        f0, f1 = self.fill(0, b0), self.fill(1, b1)
        if f0 == self.ways and f1 == self.ways:
            return None
        table = 1 if f1 < f0 else 0
        bucket = (b0, b1)[table]
        ways = self.used[table].setdefault(bucket, set())
        way = min(w for w in range(self.ways) if w not in ways)
        ways.add(way)
        return table, bucket, way

    def remove(self, table, bucket, way):
        self.used[table][bucket].remove(way)


def all_position_hashes():
    # CRC is affine in the message bits, so every key's hash is built from
    # the hash of key zero and one difference per key bit.
    base = position_hash(0, 0)
    columns = []
    for bit in range(12):
        columns.append(position_hash(1 << bit, 0) ^ base)
    for bit in range(16):
        columns.append(position_hash(0, 1 << bit) ^ base)
    hashes = np.array([base], dtype=np.uint32)
    for column in columns:
        hashes = np.concatenate([hashes, hashes ^ np.uint32(column)])
    return hashes


def key_of(code):
    return code & 0xFFF, code >> 12


def build_position_full(target_code):
    hashes = all_position_hashes()
    mask = (1 << 15) - 1
    t0 = hashes & mask
    t1 = (hashes >> 15) & mask
    target = key_of(target_code)
    assert hashes[target_code] == position_hash(*target)
    store = Store(15, 4)
    used_keys = {target_code}
    order = []
    busy = set()

    def candidates(table, bucket):
        arr = t0 if table == 0 else t1
        return np.nonzero(arr == bucket)[0]

    def insert_key(code):
        h = int(hashes[code])
        placed = store.insert(h)
        used_keys.add(code)
        order.append(code)
        return placed

    def raise_bucket(table, bucket, level):
        busy.add((table, bucket))
        while store.fill(table, bucket) < level:
            used = store.fill(table, bucket)
            other = 1 - table
            need = used if table == 0 else used + 1
            chosen = None
            for code in candidates(table, bucket):
                code = int(code)
                if code in used_keys:
                    continue
                other_bucket = int((t1 if table == 0 else t0)[code])
                if (other, other_bucket) in busy:
                    continue
                chosen = (code, other_bucket)
                if store.fill(other, other_bucket) >= need:
                    break
            code, other_bucket = chosen
            if store.fill(other, other_bucket) < need:
                raise_bucket(other, other_bucket, need)
            placed = insert_key(code)
            assert placed == (table, bucket, placed[2]), (placed, table, bucket)
        busy.discard((table, bucket))

    b0, b1 = int(t0[target_code]), int(t1[target_code])
    busy.add((0, b0))
    busy.add((1, b1))
    raise_bucket(0, b0, 4)
    raise_bucket(1, b1, 4)
    return order, target


def solve_client_ids(session, count, target_bits):
    # Client IDs whose index hash has h[27:0] equal to that of a seed ID.
    base = index_hash(session, 0)
    columns = [index_hash(session, 1 << bit) ^ base for bit in range(64)]
    want = target_bits
    rows = []
    for bit in range(28):
        row = 0
        for var in range(64):
            if (columns[var] >> bit) & 1:
                row |= 1 << var
        rhs = ((want ^ base) >> bit) & 1
        rows.append([row, rhs])
    pivots = []
    for col in range(64):
        pivot = next((r for r in range(len(pivots), 28) if (rows[r][0] >> col) & 1), None)
        if pivot is None:
            continue
        rank = len(pivots)
        rows[rank], rows[pivot] = rows[pivot], rows[rank]
        for r in range(28):
            if r != rank and (rows[r][0] >> col) & 1:
                rows[r][0] ^= rows[rank][0]
                rows[r][1] ^= rows[rank][1]
        pivots.append(col)
    free = [c for c in range(64) if c not in pivots]
    results = []
    seed = 1
    while len(results) < count:
        value = 0
        for index, col in enumerate(free):
            if (seed >> index) & 1:
                value |= 1 << col
        for rank, col in enumerate(pivots):
            bit = rows[rank][1]
            for other in free:
                if (rows[rank][0] >> other) & 1 and (value >> other) & 1:
                    bit ^= 1
            if bit:
                value |= 1 << col
        assert index_hash(session, value) & 0xFFFFFFF == want & 0xFFFFFFF
        results.append(value)
        seed += 1
    return results


def check_table_full():
    # 16,384 client IDs on each of the eight sessions, then one more.
    store = Store(14, 8)
    for session in range(8):
        for number in range(16384):
            assert store.insert(index_hash(session, 0x1000_0000 + number)) is not None
    b0, b1 = store.buckets(index_hash(0, 0x1000_0000 + 16384))
    assert not (store.fill(0, b0) == 8 and store.fill(1, b1) == 8)


# position_full.hex: keys that fill both buckets of the last key, each with
# the table and way it takes. index_full.hex: 17 client IDs of session 3 on
# one bucket pair. The placement rule is simulated here on its own.
def main():
    out = sys.argv[1] if len(sys.argv) > 1 else "."
    assert crc32c(b"123456789") == 0xE3069283
    target_code = (0x123 | (0x4567 << 12))
    order, target = build_position_full(target_code)
    store = Store(15, 4)
    for code in order:
        account, instrument = key_of(code)
        assert store.insert(position_hash(account, instrument)) is not None
    assert store.insert(position_hash(*target)) is None
    # Each line: in the target's table-0 bucket, table, way, account, instrument
    target_bucket = position_hash(*target) & 0x7FFF
    store = Store(15, 4)
    with open(f"{out}/position_full.hex", "w") as handle:
        handle.write("// Generated by dv/tests/cases/hash_cases.py\n")
        for code in order + [target_code]:
            account, instrument = key_of(code)
            placed = store.insert(position_hash(account, instrument))
            if placed is None:
                placed = (0, target_bucket, 0)
                in_target = 0
            else:
                in_target = int(placed[0] == 0 and placed[1] == target_bucket)
            handle.write(f"{in_target:x}{placed[0]:x}{placed[2]:x}{account:03x}{instrument:04x}\n")
    ids = solve_client_ids(3, 17, index_hash(3, 0x5151))
    store = Store(14, 8)
    for number, client_id in enumerate(ids[:16]):
        placed = store.insert(index_hash(3, client_id))
        assert placed[0] == number % 2 and placed[2] == number // 2
    assert store.insert(index_hash(3, ids[16])) is None
    with open(f"{out}/index_full.hex", "w") as handle:
        handle.write("// Generated by dv/tests/cases/hash_cases.py\n")
        for client_id in ids:
            handle.write(f"{client_id:016x}\n")
    check_table_full()
    print(f"{len(order)} position keys, {len(ids)} client IDs")


if __name__ == "__main__":
    main()
