#!/usr/bin/env python3
"""Top-level test vectors"""

import json
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL = os.path.join(HERE, "..", "..", "model")
sys.path.insert(0, MODEL)

import gen_top_acq  # noqa: E402
from itz_model import cacq, facq  # noqa: E402

# Scenario of each test that reads vectors: rate, seed, PRNs in the signal, search settings
SCENARIOS = {
    "acq": (8.184e6, 1, 2, "short"),
    "acq_r8": (8.184e6, 1, 2, "narrow"),
    "acq_r32": (32.736e6, 4, 2, "short"),
    "search_time": (8.184e6, 3, 1, "target"),
    "dma_err": (8.184e6, 5, 1, "many"),
    "ring_full": (8.184e6, 5, 1, "many"),
    "late": (8.184e6, 5, 1, "many"),
    "repeat": (8.184e6, 5, 1, "many"),
}

# Fine start of the late test, in samples after the end of the sample file
LATE_FINE_START_DELAY = 10000

# Fine acquisition of the late and repeat tests: T = 20 ms, N_B = 1, 64 rate bins, N_f = 64
LATE_FINE = {"t": 20, "nb": 1, "nb0": 64, "log2_nf": 6}
FA_CFG = 0x0B0
FA_RATE_THR = 0x0B4
FA_RES_THR = 0x0B8

# Changes to the target search (N = 2,048, K = 10, 41 hypotheses, one mask). A narrow search takes five
# hypotheses around the searched signal.
SETTINGS = {
    "target": {},
    "short": {"BLOCKS": 4},
    "narrow": {"BLOCKS": 2, "DOP_COUNT": 5},
    "many": {"LOG2N": 6, "BLOCKS": 8, "THRESHOLD": 0, "DEDUP": 0, "ACQ_RING_LOG2": 6},
}


def main():
    terrestrial = "--terrestrial" in sys.argv
    arguments = [argument for argument in sys.argv[1:] if argument != "--terrestrial"]
    if not arguments:
        print("usage: gen_vectors.py <out_dir> [test] [--terrestrial]")
        return 2
    out_dir = arguments[0]
    name = arguments[1] if len(arguments) > 1 else "regs"
    os.makedirs(out_dir, exist_ok=True)
    for prefix in ("track", "e2e", "obs", "boc", "sec"):
        if name.startswith(prefix + "_"):
            sys.path.insert(0, HERE)
            group = __import__("gen_" + prefix)

            # Only the BOC cases have epochs that differ between the builds
            if prefix in ("boc", "sec"):
                return group.main(out_dir, name, "terr" if terrestrial else "hd")
            return group.main(out_dir, name)
    if name not in SCENARIOS:
        print(f"gen_vectors: test {name} needs no vectors")
        return 0
    rate, seed, prns, settings = SCENARIOS[name]
    for key, value in SETTINGS[settings].items():
        setattr(gen_top_acq, key, value)

    # Use the id of the first search after reset, which the records carry
    gen_top_acq.SEARCH_ID = 1
    sys.argv = ["gen_top_acq.py", out_dir, "--rate", repr(rate), "--seed", str(seed), "--prns", str(prns)]
    print(f"gen_vectors: {name} at {rate / 1e6:.3f} Msps, seed {seed}, {prns} PRN, {settings} search")
    status = gen_top_acq.main()
    if status:
        return status
    late = name in ("late", "repeat")
    if late:
        delay_fine_start(out_dir, LATE_FINE_START_DELAY)
        write_fine_script(out_dir, not terrestrial)
    write_expectations(out_dir, rate, late=late)
    return 0


def delay_fine_start(out_dir, delay):
    """Move the fine start of the search later, so the first candidates find free slots."""
    search_path = os.path.join(out_dir, "search.apb")
    writes = list(read_apb_list(search_path))
    fine_start = None
    for index, (address, data) in enumerate(writes):
        if address == 0x07C:
            fine_start = data + delay
            writes[index] = (address, fine_start & 0xFFFFFFFF)
        elif address == 0x080:
            writes[index] = (address, 0)
    gen_top_acq.write_apb(search_path, writes)
    candidates_path = os.path.join(out_dir, "candidates.hex")
    with open(candidates_path) as handle:
        candidates = [int(line, 16) for line in handle if line.strip()]
    mask = ((1 << 48) - 1) << 240
    with open(candidates_path, "w") as handle:
        for packed in candidates:
            handle.write(f"{(packed & ~mask) | fine_start << 240:080x}\n")
    print(f"gen_vectors: fine start moved to sample {fine_start}")


def write_fine_script(out_dir, high_dynamic):
    """FA_CFG and the chi-square thresholds at Pfa 1e-3, computed as for the end-to-end cases."""
    sys.path.insert(0, HERE)
    import gen_e2e
    registers = gen_e2e.fine_registers(LATE_FINE, high_dynamic)
    gen_top_acq.write_apb(os.path.join(out_dir, "fine.apb"),
                          [(FA_CFG, registers["fa_cfg"]), (FA_RATE_THR, registers["rate_thr"]),
                           (FA_RES_THR, registers["res_thr"])])
    print(f"gen_vectors: fine thresholds {registers['rate_thr'] / 256.0:.3f} (rate) and "
          f"{registers['res_thr'] / 256.0:.3f} (residual) times the noise estimate")
    return registers


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def read_apb_list(path):
    with open(path) as handle:
        for line in handle:
            if line.strip():
                address, data = line.split()
                yield int(address, 16), int(data, 16)


def read_apb(path):
    with open(path) as handle:
        return {int(address, 16): int(data, 16) for address, data in (line.split() for line in handle if line.strip())}


def model_records(out_dir, candidates, status=facq.STATUS_COARSE):
    """Coarse-only records from the model, given the candidate fields as the hardware carries them."""
    registers = read_apb(os.path.join(out_dir, "setup.apb"))
    hz_to_nco = registers[gen_top_acq.HZ_TO_NCO] | registers[gen_top_acq.HZ_TO_NCO + 4] << 32
    nom_code_freq = registers[gen_top_acq.NOM_CODE_FREQ] | registers[gen_top_acq.NOM_CODE_FREQ + 4] << 32
    records = []
    for sequence, packed in enumerate(candidates):
        candidate = cacq.unpack_candidate(packed)
        # Leave out the rate and code fields of a record that does not carry them, so the model's defaults apply
        if not packed >> 320:
            for name in ("code_inc", "code_len", "boc", "sideband", "sb_rot"):
                del candidate[name]
        start = facq.dispatch(candidate, hz_to_nco, nom_code_freq)
        records.append(facq.handover_record(status, candidate, sequence, code_frac=start["code_frac"],
                                            code_chip=start["code_chip"], doppler=candidate["doppler_hz"]))
    return records


def write_expectations(out_dir, rate, late=False):
    with open(os.path.join(out_dir, "truth.json")) as handle:
        truth = json.load(handle)
    with open(os.path.join(out_dir, "candidates.hex")) as handle:
        candidates = [int(line, 16) for line in handle if line.strip()]

    # Replace the generator's records, whose dispatch takes a negative Doppler as a 32-bit word
    records_path = os.path.join(out_dir, "acq_records.hex")
    with open(records_path) as handle:
        generated = [int(line, 16) for line in handle if line.strip()]
    if late:
        with open(os.path.join(out_dir, "late_records.hex"), "w") as handle:
            for record in model_records(out_dir, candidates, facq.STATUS_LATE):
                handle.write(f"{record:064x}\n")
    records = model_records(out_dir, candidates)
    for sequence, (old, new) in enumerate(zip(generated, records)):
        if old != new:
            print(f"gen_vectors: record {sequence} recomputed from the 32-bit candidate fields, "
                  f"word 2 {field(old, 128, 64):016x} becomes {field(new, 128, 64):016x}")
    with open(records_path, "w") as handle:
        for record in records:
            handle.write(f"{record:064x}\n")
    with open(os.path.join(out_dir, "expect.txt"), "w") as handle:
        handle.write(f"rate_sps {int(round(rate))}\n")
        handle.write(f"tag_sample {truth['snapshot_tag_sample']}\n")
        handle.write(f"tag_phase {truth['snapshot_tag_phase']}\n")
        handle.write(f"candidates {len(candidates)}\n")
        handle.write(f"fine_start {field(candidates[0], 240, 48)}\n")
    print(f"gen_vectors: {len(candidates)} candidates, tag sample {truth['snapshot_tag_sample']}")


if __name__ == "__main__":
    sys.exit(main())
