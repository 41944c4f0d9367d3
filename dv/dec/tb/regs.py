"""Register helpers of the decoder testbench."""

from dec_model import regmap as rm

STATUS_BUSY = (1 << rm.STATUS_X_BUSY) | (1 << rm.STATUS_Z_BUSY)
STATUS_ACTIVE = (1 << rm.STATUS_RUNNING) | (1 << rm.STATUS_STOPPING)
RECORD_BITS = 128
SLOT_KEEP_BITS = 16
END_DROP_BIT = 32 + rm.FLAG_DROP


def quiet_registers():
    """Registers whose reads are exact once the block is quiet."""
    addrs = [rm.REG_STATUS, rm.REG_ERROR, rm.REG_ROUNDS, rm.REG_SESSION]
    addrs += [rm.count_addr(i) for i in range(rm.COUNTERS)]
    addrs += [rm.frame_addr(t, w) for t in (0, 1) for w in range(rm.FRAME_WORDS)]
    return addrs


def setting_registers(n_qubits):
    """Registers that hold what software wrote, and the identification."""
    return [rm.REG_ID, rm.REG_BUILD, rm.REG_IRQ_ENABLE, rm.REG_CONFIG, rm.REG_N_ROUNDS,
            rm.REG_ROUND_TIMEOUT, rm.REG_DECODE_LIMIT, rm.map_addr(0), rm.map_addr(n_qubits - 1)]


def name_of(addr):
    names = {rm.REG_ID: "ID", rm.REG_BUILD: "BUILD", rm.REG_CTRL: "CTRL", rm.REG_STATUS: "STATUS",
             rm.REG_ERROR: "ERROR", rm.REG_IRQ_ENABLE: "IRQ_ENABLE", rm.REG_CONFIG: "CONFIG",
             rm.REG_N_ROUNDS: "N_ROUNDS", rm.REG_ROUND_TIMEOUT: "ROUND_TIMEOUT",
             rm.REG_DECODE_LIMIT: "DECODE_LIMIT", rm.REG_ROUNDS: "ROUNDS", rm.REG_SESSION: "SESSION"}
    for index, name in enumerate(rm.COUNTER_NAMES):
        names[rm.count_addr(index)] = f"COUNT[{name}]"
    for t, letter in enumerate("XZ"):
        for word in range(rm.FRAME_WORDS):
            names[rm.frame_addr(t, word)] = f"FRAME_{letter}[{word}]"
    if addr in names:
        return names[addr]
    if addr >= rm.REG_MAP_BASE:
        return f"MAP[{(addr - rm.REG_MAP_BASE) // 4}]"
    return f"{addr:#05x}"


def flag_names(flags):
    return "+".join(name for bit, name in enumerate(rm.FLAG_NAMES) if flags >> bit & 1) or "none"
