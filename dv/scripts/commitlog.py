"""Commit log parsing and comparison"""

import re
import subprocess
from typing import Iterable, Iterator, List, Optional, Tuple

COMMIT_RE = re.compile(r"^core\s+(\d+):\s+(\d|-)\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")
TRAP_RE = re.compile(r"^core\s+(\d+):\s+exception\s+(.+?),\s+epc\s+0x([0-9a-f]+)$")
REGISTER_RE = re.compile(r"^([xf])(\d+)$")
CSR_RE = re.compile(r"^c(\d+)_\w+$")
HEX_RE = re.compile(r"^0x[0-9a-f]+$")

# Counter CSRs whose values depend on timing
COUNTER_CSRS = {0xC00, 0xC01, 0xC02, 0xB00, 0xB02}

# Machine-mode CSRs whose logged writes are compared
COMPARED_CSRS = {
    0x300, 0x301, 0x302, 0x303, 0x304, 0x305, 0x306, 0x340, 0x341, 0x342, 0x343, 0x344, 0xB00, 0xB02
}

IO_LIMIT = 0x8000_0000


class LogError(Exception):
    """A log that cannot be read."""


class Record:
    """One commit or trap; a commit keeps its text and is split into fields only when needed."""

    __slots__ = ("kind", "line", "pc", "text", "cause", "tval", "_fields")

    def __init__(self, kind, line, pc, text="", cause=""):
        self.kind = kind
        self.line = line
        self.pc = pc
        self.text = text
        self.cause = cause
        self.tval = None
        self._fields = None

    def fields(self):
        """Return priv, insn, insn digits, registers, CSRs, loads and stores of a commit."""
        if self._fields is None:
            match = COMMIT_RE.match("core 0: " + self.text)
            if not match:
                raise LogError(f"line {self.line}: cannot read '{self.text}'")
            insn_text = match.group(4)
            regs, csrs, loads, stores = _parse_tail(match.group(5), self.line)
            # A log without the privilege level shows '-'
            priv = None if match.group(2) == "-" else int(match.group(2))
            self._fields = (priv, int(insn_text, 16), len(insn_text), regs, csrs, loads, stores)
        return self._fields

    @property
    def insn(self):
        return self.fields()[1]

    @property
    def stores(self):
        return self.fields()[6] if " mem " in self.text else []

    def describe(self) -> str:
        if self.kind == "trap":
            tval = "" if self.tval is None else f" tval 0x{self.tval:016x}"
            return f"{self.cause} at pc 0x{self.pc:016x}{tval}"
        _, insn, digits, regs, _, _, stores = self.fields()
        parts = [f"pc 0x{self.pc:016x} insn 0x{insn:0{digits}x}"]
        parts += [f"{kind}{number}=0x{value:016x}" for kind, number, value in regs]
        parts += [f"store 0x{addr:016x}=0x{value:0{2 * size}x}" for addr, value, size in stores]
        return " ".join(parts)


def _parse_tail(tail: str, number: int):
    regs, csrs, loads, stores = [], [], [], []
    tokens = tail.split()
    i = 0
    while i < len(tokens):
        token = tokens[i]
        register = REGISTER_RE.match(token)
        csr = CSR_RE.match(token)
        if register and i + 1 < len(tokens) and HEX_RE.match(tokens[i + 1]):
            regs.append((register.group(1), int(register.group(2)), int(tokens[i + 1], 16)))
            i += 2
        elif csr and i + 1 < len(tokens) and HEX_RE.match(tokens[i + 1]):
            csrs.append((int(csr.group(1)), int(tokens[i + 1], 16)))
            i += 2
        elif token == "mem" and i + 1 < len(tokens) and HEX_RE.match(tokens[i + 1]):
            address = int(tokens[i + 1], 16)
            if i + 2 < len(tokens) and HEX_RE.match(tokens[i + 2]):
                digits = len(tokens[i + 2]) - 2
                if digits not in (2, 4, 8, 16):
                    raise LogError(f"line {number}: store value {tokens[i + 2]} has an odd width")
                stores.append((address, int(tokens[i + 2], 16), digits // 2))
                i += 3
            else:
                loads.append(address)
                i += 2
        else:
            raise LogError(f"line {number}: cannot read '{token}' in '{tail.strip()}'")
    return regs, csrs, loads, stores


def parse(lines: Iterable[str]) -> Iterator[Record]:
    """Yield commit and trap records; raise LogError on a line that is not understood."""
    pending_trap: Optional[Record] = None
    for number, raw in enumerate(lines, 1):
        parts = raw.split(None, 3)
        if not parts:
            continue
        if len(parts) < 3 or parts[0] != "core" or not parts[1].endswith(":"):
            raise LogError(f"line {number}: cannot read '{raw.rstrip()}'")
        kind = parts[2]
        if kind == "tval":
            if pending_trap is None or pending_trap.tval is not None or len(parts) != 4:
                raise LogError(f"line {number}: tval without an exception line")
            pending_trap.tval = int(parts[3], 16)
            continue
        if pending_trap is not None:
            yield pending_trap
            pending_trap = None
        if (kind.isdigit() or kind == "-") and len(parts) == 4:
            # Commit: keep the text after the core number and check its shape
            text = raw[raw.index(":") + 1:].strip()
            fields = text.split(None, 2)
            if len(fields) < 2 or not fields[1].startswith("0x") or not text.count("(0x"):
                raise LogError(f"line {number}: cannot read '{raw.rstrip()}'")
            try:
                pc = int(fields[1], 16)
            except ValueError as error:
                raise LogError(f"line {number}: cannot read '{raw.rstrip()}'") from error
            yield Record("commit", number, pc, text=text)
        elif kind.startswith("0x") or kind == ">>>>":
            continue
        elif kind == "exception":
            trap = TRAP_RE.match(raw.rstrip("\n"))
            if not trap:
                raise LogError(f"line {number}: cannot read '{raw.rstrip()}'")
            pending_trap = Record("trap", number, int(trap.group(3), 16), cause=trap.group(2))
        else:
            raise LogError(f"line {number}: cannot read '{raw.rstrip()}'")
    if pending_trap is not None:
        yield pending_trap


def is_counter_read(insn: int) -> bool:
    """True for a CSR instruction that reads a timing-dependent counter."""
    return (insn & 0x7F) == 0x73 and ((insn >> 12) & 7) not in (0, 4) and (insn >> 20) in COUNTER_CSRS


def compare_records(expected: Record, seen: Record, strict: bool) -> str:
    """Describe the first difference between two records; empty when they match."""
    if expected.kind != seen.kind:
        return f"expected {expected.describe()}, seen {seen.describe()}"
    if expected.kind == "trap":
        if expected.cause != seen.cause or expected.pc != seen.pc or expected.tval != seen.tval:
            return f"expected {expected.describe()}, seen {seen.describe()}"
        return ""
    if expected.text == seen.text:
        return ""
    difference = f"expected {expected.describe()}, seen {seen.describe()}"
    e_priv, e_insn, _, e_regs, e_csrs, e_loads, e_stores = expected.fields()
    s_priv, s_insn, _, s_regs, s_csrs, s_loads, s_stores = seen.fields()
    if expected.pc != seen.pc or e_insn != s_insn:
        return difference

    # Counter reads and I/O loads take their values from the machine that ran them
    skip_value = is_counter_read(e_insn) or any(address < IO_LIMIT for address in e_loads)
    expected_regs = [(kind, number, None if skip_value else value) for kind, number, value in e_regs]
    seen_regs = [(kind, number, None if skip_value else value) for kind, number, value in s_regs]
    if expected_regs != seen_regs or e_stores != s_stores:
        return difference
    if strict:
        if e_priv != s_priv:
            return f"expected privilege {e_priv}, seen {s_priv} at pc 0x{seen.pc:016x}"
        if e_loads != s_loads:
            return f"expected load addresses {[hex(a) for a in e_loads]}, seen {[hex(a) for a in s_loads]}"
        expected_csrs = [entry for entry in e_csrs if entry[0] in COMPARED_CSRS]
        seen_csrs = [entry for entry in s_csrs if entry[0] in COMPARED_CSRS]
        if not skip_value and expected_csrs != seen_csrs:
            show = lambda entries: " ".join(f"c{n:03x}=0x{v:016x}" for n, v in entries) or "none"
            return f"expected CSR writes {show(expected_csrs)}, seen {show(seen_csrs)} at pc 0x{seen.pc:016x}"
    return ""


def writes_tohost(record: Record, tohost: int) -> bool:
    # Look for the doubleword's address in the text before splitting it
    if record.kind != "commit" or f"mem 0x{tohost >> 4:015x}" not in record.text:
        return False
    return any(tohost <= address < tohost + 8 for address, _, _ in record.stores)


def program_records(records: Iterable[Record], entry: int, tohost: int) -> Iterator[Record]:
    """Skip records before the program entry and stop after the store to tohost."""
    started = False
    for record in records:
        if not started:
            if record.kind == "commit" and record.pc == entry:
                started = True
            else:
                continue
        yield record
        if writes_tohost(record, tohost):
            return


def tohost_value(record: Record, tohost: int) -> Optional[int]:
    for address, value, size in record.stores:
        if address == tohost and size == 8:
            return value
    return None


class Spike:
    """Spike running one program, with its commit log read from a pipe."""

    def __init__(self, spike: str, isa: str, elf: str, hart_id: int = 0, copy_to: Optional[str] = None):
        # Name the pipe by its descriptor: a machine whose /dev/stdout had been replaced by a plain
        # file gave Spike's whole log to that file and none to the pipe
        command = [spike, f"--isa={isa}", f"--hartids={hart_id}", "-l", "--log-commits", "--log=/proc/self/fd/1", elf]
        self.command = " ".join(command)
        try:
            self.process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True)
        except OSError as error:
            raise LogError(f"cannot run {spike}: {error}") from error
        self.copy = open(copy_to, "w") if copy_to else None

    def lines(self) -> Iterator[str]:
        for line in self.process.stdout:
            if self.copy:
                self.copy.write(line)
            yield line

    def stop(self) -> Tuple[int, str]:
        """End Spike (it keeps running after tohost until the host notices) and return its status and errors."""
        if self.process.poll() is None:
            self.process.kill()
        self.process.stdout.close()
        errors = self.process.stderr.read()
        self.process.stderr.close()
        status = self.process.wait()
        if self.copy:
            self.copy.close()
        return status, errors


def elf_symbols(elf: str, names: List[str], readelf: str = "riscv64-unknown-elf-readelf") -> dict:
    """Return the entry point and the named symbols of an ELF file."""
    try:
        header = subprocess.run([readelf, "-h", elf], capture_output=True, text=True, check=True).stdout
        table = subprocess.run([readelf, "-sW", elf], capture_output=True, text=True, check=True).stdout
    except (OSError, subprocess.CalledProcessError) as error:
        raise LogError(f"cannot read {elf} with {readelf}: {error}") from error
    result = {}
    match = re.search(r"Entry point address:\s+0x([0-9a-f]+)", header)
    if not match:
        raise LogError(f"{elf} has no entry point")
    result["entry"] = int(match.group(1), 16)
    for line in table.splitlines():
        fields = line.split()
        if len(fields) == 8 and fields[7] in names:
            result[fields[7]] = int(fields[1], 16)
    for name in names:
        if name not in result:
            raise LogError(f"{elf} has no symbol {name}")
    return result
