#!/usr/bin/env python3
"""Compare the reference model's walks and faults with QEMU on the same page tables."""

import argparse
import subprocess
import sys
from dataclasses import dataclass
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import Access, Allocator, FaultKind, Memory, OwnConfig, Priv, translate  # noqa: E402
from model.cases import CSR_ORDER, CaseAccess, CaseBuilder, load_cases  # noqa: E402
from random_cases import random_cases  # noqa: E402

# Memory map of the emulated machine (virt board, 2 GiB of DRAM from 0x8000_0000)
CASE_TABLE = 0x8100_0000
CASE_MAGIC = 0x5047_4F49_5353_0001
TABLE_POOL = (0x8200_0000, 0x0200_0000)
DRAM = (0x8000_0000, 0x1_0000_0000)
HARNESS_END = 0x8100_0000
TAG = 0xA500_0000_0000_0000
STORE_VALUE = 0x5700_0000_0000_0000

IMPLICIT_TINST = (0x2000, 0x3000, 0x2020, 0x3020)
ECALL_CAUSES = {(Priv.U, False): 8, (Priv.S, False): 9, (Priv.U, True): 8, (Priv.S, True): 10}
PRIV_NAMES = {Priv.U: "U", Priv.S: "S"}


@dataclass
class Probe:
    """One access of one case, with the model's answer."""
    access: CaseAccess
    expected: object
    fetch_tag: int = 0
    expected_value: int | None = None
    expected_readback: int | None = None

    @property
    def request(self):
        return self.access.request

    @property
    def ctx(self):
        return self.access.ctx

    @property
    def key(self):
        return f"{self.access.case}#{self.access.index}"

    @property
    def label(self):
        access = Access(self.request.access).name.lower()
        extra = " hlvx" if self.request.hlvx else ""
        if self.request.access == Access.AMO and self.ctx.virt:
            extra = " (as hsv.d)"
        virt = "V" if self.ctx.virt else ""
        return (f"{self.access.case} #{self.access.index}: {virt}{PRIV_NAMES[self.ctx.priv]}"
                f" {access}{extra} {self.request.vaddr:#x}")

    def words(self):
        values = [self.access.csr_value(select) for select in CSR_ORDER]
        return values + [int(self.ctx.priv), int(self.ctx.virt)]


class Suite:
    """Every case of the run on one memory image."""

    def __init__(self):
        self.memory = Memory()
        self.builder = CaseBuilder(self.memory, Allocator(*TABLE_POOL))
        self.probes = []
        self.table_pages = set()

    def add_case(self, case):
        tables = self.builder.build(case)
        self.table_pages |= tables.host_pages()
        for access in tables.accesses:
            expected = translate(self.memory, access.ctx, access.request, OwnConfig())
            self.probes.append(Probe(access, expected))

    # Data pages, fetch code and store values
    def finish(self):
        used = {address & ~0xFFF for address in self.memory.words()}
        tagged = set()
        code = {}
        for number_, probe in enumerate(self.probes):
            result = probe.expected
            if not result.ok:
                continue
            pa = result.paddr
            page = pa & ~0xFFF
            if not (DRAM[0] <= pa < DRAM[1]) or pa < HARNESS_END + 0x1000 or page in self.table_pages:
                raise ValueError(f"{probe.label}: expected address {pa:#x} is not a data page")
            if page not in used and page not in tagged:
                for offset in range(0, 4096, 8):
                    self.memory.write64(page + offset, TAG | (page + offset))
                tagged.add(page)
            if probe.request.access == Access.EXEC:
                tag = 1 + number_ % 2000
                if pa in code and code[pa] != tag:
                    tag = code[pa]
                code[pa] = tag
                probe.fetch_tag = tag
        for pa, tag in code.items():
            self._write32(pa, (tag << 20) | (10 << 7) | 0x13)
            self._write32(pa + 4, 0x73)

        shadow = dict(self.memory.words())
        for number_, probe in enumerate(self.probes):
            result = probe.expected
            if not result.ok or probe.request.access == Access.EXEC:
                continue
            word_address = result.paddr & ~7
            word = shadow.get(word_address, 0)
            if probe.request.hlvx:
                probe.expected_value = (word >> (8 * (result.paddr & 4))) & 0xFFFF_FFFF
            elif probe.request.access == Access.LOAD:
                probe.expected_value = word
            else:
                value = STORE_VALUE | number_
                amo = probe.request.access == Access.AMO and not probe.ctx.virt
                probe.expected_value = word if amo else None
                probe.expected_readback = value
                shadow[word_address] = value

    def _write32(self, address, value):
        word = self.memory.read64(address & ~7)
        shift = 8 * (address & 4)
        self.memory.write64(address & ~7, (word & ~(0xFFFF_FFFF << shift)) | value << shift)

    # Image for the emulator
    def case_table(self):
        words = [CASE_MAGIC, len(self.probes)] + [0] * 6
        for number_, probe in enumerate(self.probes):
            readback = probe.expected.paddr & ~7 if probe.expected_readback is not None else 0
            value = STORE_VALUE | number_
            words += probe.words() + [int(probe.request.access), int(probe.request.hlvx),
                                    probe.request.vaddr, readback, value, 0, 0]
        return b"".join(word.to_bytes(8, "little") for word in words)

    def images(self, build):
        """Write the memory as files of contiguous pages; returns (address, path) pairs."""
        runs = []
        for page, data in self.memory.pages():
            if runs and runs[-1][0] + len(runs[-1][1]) == page:
                runs[-1][1].extend(data)
            else:
                runs.append([page, bytearray(data)])
        runs.append([CASE_TABLE, bytearray(self.case_table())])
        files = []
        for address, data in runs:
            path = build / f"image_{address:010x}.bin"
            path.write_bytes(bytes(data))
            files.append((address, path))
        return files


def compare(probe, fields):
    """List of differences between the emulator's record and the model's answer."""
    trapped, cause, tval, tval2, tinst, value, readback = fields
    result = probe.expected
    problems = []
    if not result.ok:
        if not trapped:
            return [f"expected {result.describe()}, the access completed"]
        if cause != result.cause:
            problems.append(f"cause {cause} instead of {result.cause}")
        if tval != probe.request.vaddr:
            problems.append(f"tval {tval:#x} instead of {probe.request.vaddr:#x}")
        if result.fault == FaultKind.GUEST_PAGE and cause == result.cause:
            if tval2 != result.gpa >> 2:
                problems.append(f"htval {tval2:#x} instead of {result.gpa >> 2:#x}")
            if (tinst in IMPLICIT_TINST) != result.implicit:
                problems.append(f"tinst {tinst:#x} does not match implicit={result.implicit}")
        return problems
    if probe.request.access == Access.EXEC:
        ecall = ECALL_CAUSES[(probe.ctx.priv, probe.ctx.virt)]
        if not trapped or cause != ecall:
            return [f"expected the fetch at pa {result.paddr:#x} to reach ecall (cause {ecall}),"
                    f" got cause {cause} tval {tval:#x}" if trapped else "no trap"]
        if value != probe.fetch_tag:
            problems.append(f"fetched code tag {value:#x} instead of {probe.fetch_tag:#x}")
        return problems
    if trapped:
        return [f"expected pa {result.paddr:#x}, got cause {cause} tval {tval:#x} htval {tval2:#x}"]
    if probe.expected_value is not None and value != probe.expected_value:
        problems.append(f"loaded {value:#x} instead of {probe.expected_value:#x}"
                        f" (the word at pa {result.paddr:#x})")
    if probe.expected_readback is not None and readback != probe.expected_readback:
        problems.append(f"pa {result.paddr & ~7:#x} holds {readback:#x} after the store,"
                        f" not {probe.expected_readback:#x}")
    return problems


def load_known(path):
    known = {}
    if path and Path(path).exists():
        for line in Path(path).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                label, reason = (part.strip() for part in line.split("|", 1))
                known[label] = reason
    return known


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="+", help="case description files (JSON)")
    parser.add_argument("--elf", required=True, help="harness ELF")
    parser.add_argument("--build", required=True, help="folder for images, log and report")
    parser.add_argument("--qemu", default="qemu-system-riscv64")
    parser.add_argument("--known", help="file of known differences: file/case#index | reason")
    parser.add_argument("--timeout", type=int, default=120)
    parser.add_argument("--random-seed", type=int, help="add random cases drawn from this seed")
    parser.add_argument("--random-rounds", type=int, default=1,
                        help="random cases per mode combination")
    args = parser.parse_args()

    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    for old in build.glob("image_*.bin"):
        old.unlink()

    suite = Suite()
    cases = load_cases(args.cases)
    if args.random_seed is not None:
        cases += random_cases(args.random_seed, args.random_rounds)
    for case in cases:
        suite.add_case(case)
    suite.finish()
    images = suite.images(build)

    command = [args.qemu, "-M", "virt", "-cpu", "rv64,h=true,svnapot=true,svpbmt=true",
               "-m", "2G", "-bios", "none", "-nographic", "-kernel", args.elf]
    for address, path in images:
        command += ["-device", f"loader,file={path},addr={address:#x},force-raw=on"]
    (build / "qemu.cmd").write_text(" ".join(command) + "\n")
    run = subprocess.run(command, capture_output=True, text=True, timeout=args.timeout)
    (build / "uart.log").write_text(run.stdout + run.stderr)

    records = {}
    for line in run.stdout.splitlines():
        if line.startswith("R "):
            fields = [int(item, 16) for item in line.split()[1:]]
            records[fields[0]] = fields[1:]

    known = load_known(args.known)
    report = []
    failures = 0
    expected_differences = 0
    agreed = 0
    for number_, probe in enumerate(suite.probes):
        key = probe.key
        if number_ not in records:
            problems = ["no result from the emulator"]
        else:
            problems = compare(probe, records[number_])
        expected = probe.expected.describe()
        if not problems:
            agreed += 1
            report.append(f"agree  {probe.label}: {expected}")
        elif key in known:
            expected_differences += 1
            report.append(f"known  {probe.label}: model {expected}; {'; '.join(problems)}"
                          f" [{known[key]}]")
        else:
            failures += 1
            report.append(f"DIFFER {probe.label}: model {expected}; {'; '.join(problems)}")
    summary = (f"{len(suite.probes)} accesses: {agreed} agree, {expected_differences} known"
               f" differences, {failures} unexplained differences")
    report.append(summary)
    (build / "report.txt").write_text("\n".join(report) + "\n")
    for line in report:
        if not line.startswith("agree"):
            print(line)
    if "END" not in run.stdout:
        print("the emulator did not finish the case list")
        return 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
