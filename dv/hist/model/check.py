#!/usr/bin/env python3
"""Histogrammer test checker."""

import argparse
import importlib.util
import os
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
CASES = os.path.join(REPO, "dv", "tests", "cases", "hist")
sys.path.insert(0, HERE)
sys.path.append(CASES)

import thy_hist_model as model
from thy_hist_model import Access, Build, ErrorRange, Inputs


class FolderError(Exception):
    pass


class ImageList(list):
    """The words of one image, with the count its header announced."""


def log(text):
    print(text, flush=True)


def rows(folder, name, shapes, required=True):
    """Return the split lines of ``name``, each matching one of the field counts in ``shapes``."""
    path = os.path.join(folder, name)
    if not os.path.exists(path):
        if required:
            raise FolderError(f"{name} is missing")
        return []
    result = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if shapes is not None and len(words) not in shapes:
                raise FolderError(f"{name}:{number}: cannot parse '{line.strip()}'")
            result.append((number, words))
    return result


def number(text, base=10, where=""):
    try:
        return int(text, base)
    except ValueError:
        raise FolderError(f"{where}: '{text}' is not a number") from None


def read_keys(folder, name):
    values = {}
    for line_number, words in rows(folder, name, None):
        if len(words) < 3 or words[1] != "=":
            raise FolderError(f"{name}:{line_number}: expected key = value")
        values[words[0]] = words[2:]
    return values


def read_stimulus(folder):
    config = {key: value[0] for key, value in read_keys(folder, "test.cfg").items()}
    for key in ("name", "build", "seed", "cycles", "watchdog"):
        if key not in config:
            raise FolderError(f"test.cfg has no {key}")
    stimulus = {"config": config}
    stimulus["resets"] = [(number(w[0], where=f"reset.txt:{n}"), number(w[1], where=f"reset.txt:{n}"))
                          for n, w in rows(folder, "reset.txt", (2,))]
    stimulus["records"] = [(number(w[0], where=f"records.txt:{n}"),
                            number(w[1], where=f"records.txt:{n}"),
                            number(w[2], 16, f"records.txt:{n}"))
                           for n, w in rows(folder, "records.txt", (3,))]
    stimulus["frames"] = [number(w[0], where=f"frame.txt:{n}")
                          for n, w in rows(folder, "frame.txt", (1,))]
    commands = []
    for n, w in rows(folder, "apb.txt", (4, 6)):
        where = f"apb.txt:{n}"
        if w[1] == "W" and len(w) == 6:
            commands.append(("W", number(w[0], where=where), number(w[2], 16, where),
                             number(w[3], 16, where)))
        elif w[1] == "R" and len(w) == 4:
            commands.append(("R", number(w[0], where=where), number(w[2], 16, where)))
        elif w[1] == "P" and len(w) == 6:
            commands.append(("P", number(w[0], where=where), number(w[2], 16, where),
                             number(w[3], 16, where), number(w[4], 16, where),
                             number(w[5], where=where)))
        else:
            raise FolderError(f"{where}: cannot parse the access")
    stimulus["apb"] = commands
    memory = read_keys(folder, "memory.cfg")
    stimulus["memory"] = memory
    stimulus["errors"] = [ErrorRange(w[0], number(w[1], where=f"errors.txt:{n}"),
                                     number(w[2], where=f"errors.txt:{n}"),
                                     number(w[3], 16, f"errors.txt:{n}"),
                                     number(w[4], 16, f"errors.txt:{n}"))
                          for n, w in rows(folder, "errors.txt", (5,), required=False)]
    stimulus["presets"] = {number(w[0], 16, f"preset.txt:{n}"): number(w[1], 16, f"preset.txt:{n}")
                           for n, w in rows(folder, "preset.txt", (2,), required=False)}
    stimulus["strays"] = [(number(w[0], where=f"stray.txt:{n}"), w[1],
                           number(w[2], where=f"stray.txt:{n}"))
                          for n, w in rows(folder, "stray.txt", (3,), required=False)]
    return stimulus


def read_monitors(folder, build):
    path = os.path.join(folder, "mon_end.txt")
    if not os.path.exists(path):
        raise FolderError("mon_end.txt is missing")
    end = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) >= 2:
                end[words[0]] = words[1:]
    inputs = Inputs(build)
    inputs.resets = [(number(w[0], where=f"mon_reset.txt:{n}"),
                      number(w[1], where=f"mon_reset.txt:{n}"))
                     for n, w in rows(folder, "mon_reset.txt", (2,))]
    inputs.takes = [(number(w[0], where=f"mon_take.txt:{n}"), number(w[1], 16, f"mon_take.txt:{n}"))
                    for n, w in rows(folder, "mon_take.txt", (2,))]
    inputs.frames = [number(w[0], where=f"mon_frame.txt:{n}")
                     for n, w in rows(folder, "mon_frame.txt", (1,))]
    for n, w in rows(folder, "mon_apb.txt", (5,)):
        where = f"mon_apb.txt:{n}"
        cycle = number(w[0], where=where)
        if w[1] == "W":
            inputs.accesses.append(Access(cycle, True, number(w[2], 16, where),
                                          data=number(w[3], 16, where),
                                          pslverr=number(w[4], where=where), line=n))
        elif w[1] == "R":
            inputs.accesses.append(Access(cycle, False, number(w[2], 16, where),
                                          rdata=number(w[3], 16, where),
                                          pslverr=number(w[4], where=where), line=n))
        else:
            raise FolderError(f"{where}: expected W or R")
    inputs.bank_lines = [(number(w[0], where=f"mon_bank.txt:{n}"),
                          number(w[1], where=f"mon_bank.txt:{n}"),
                          number(w[2], where=f"mon_bank.txt:{n}"))
                         for n, w in rows(folder, "mon_bank.txt", (3,))]
    image = None
    for n, w in rows(folder, "mon_image.txt", (2, 4)):
        where = f"mon_image.txt:{n}"
        if w[0] == "close" and len(w) == 4:
            image = ImageList()
            image.words = number(w[3], where=where)
            image.line = n
            key = (number(w[1], where=where), number(w[2], where=where))
            inputs.images[key] = image
        elif len(w) == 2 and image is not None:
            image.append((number(w[0], 16, where), number(w[1], 16, where)))
        else:
            raise FolderError(f"{where}: cannot parse")
    for image in inputs.images.values():
        if len(image) != image.words:
            raise FolderError(f"mon_image.txt:{image.line}: announces {image.words} words, "
                              f"lists {len(image)}")
    inputs.strays = [(number(w[0], where=f"mon_stray.txt:{n}"), w[1],
                      number(w[2], where=f"mon_stray.txt:{n}"))
                     for n, w in rows(folder, "mon_stray.txt", (3,), required=False)]
    inputs.irq = [(number(w[0], where=f"mon_irq.txt:{n}"), number(w[1], where=f"mon_irq.txt:{n}"))
                  for n, w in rows(folder, "mon_irq.txt", (2,), required=False)]
    return end, inputs


def compare_ports(stimulus, end, inputs):
    """Return the differences between what the testbench was told to drive and what it saw."""
    problems = []
    config = stimulus["config"]
    spans = [(start, start + length - 1) for start, length in sorted(stimulus["resets"])]
    if inputs.resets != spans:
        problems.append(f"mon_reset.txt shows {inputs.resets}, reset.txt asks for {spans}")
    if sorted(inputs.frames) != sorted(set(stimulus["frames"])):
        problems.append("mon_frame.txt differs from frame.txt")

    # Records in order, bit-exact, no earlier than offered
    records = stimulus["records"]
    takes = inputs.takes
    if len(takes) != len(records):
        problems.append(f"{len(takes)} records taken, records.txt offers {len(records)}")
    previous = None
    for index, ((cycle, word), (earliest, gap, wanted)) in enumerate(zip(takes, records)):
        if word != wanted:
            problems.append(f"record {index + 1} taken at {cycle} is {word:064x}, records.txt "
                            f"line offers {wanted:064x}")
            break
        offered = max(earliest, previous + 1 + gap if previous is not None else 0)
        if cycle < offered:
            problems.append(f"record {index + 1} taken at {cycle}, before it was offered at "
                            f"{offered}")
            break
        previous = cycle

    # Strays taken once each, not before asked
    asked = sorted((kind, ident, cycle) for cycle, kind, ident in stimulus["strays"])
    seen = sorted((kind, ident, cycle) for cycle, kind, ident in inputs.strays)
    if len(asked) != len(seen) or any(a[:2] != s[:2] or s[2] < a[2] for a, s in zip(asked, seen)):
        problems.append(f"mon_stray.txt shows {len(seen)} strays, stray.txt asks for {len(asked)}")

    cycles = end.get("cycles")
    if cycles is None or number(cycles[0], where="mon_end.txt") != int(config["cycles"]):
        problems.append(f"run ended at {cycles}, test.cfg asks for {config['cycles']}")
    status = end.get("status")
    if status is None:
        problems.append("mon_end.txt has no status")
    elif status[0] != "PASS":
        problems.append(f"testbench status {' '.join(status)}")
    return problems


def load_case(name):
    path = os.path.join(CASES, name + ".py")
    if not os.path.exists(path):
        return None
    spec = importlib.util.spec_from_file_location(f"hist_case_{name}", path)
    case = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(case)
    return case


def check(folder):
    start = time.perf_counter()
    stimulus = read_stimulus(folder)
    config = stimulus["config"]
    build = Build.named(config["build"])
    log(f"check {config['name']}: build {build.name}, seed {config['seed']}")
    end, inputs = read_monitors(folder, build)
    problems = compare_ports(stimulus, end, inputs)
    inputs.presets = stimulus["presets"]
    memory = stimulus["memory"]
    inputs.memory_ready = all(float(memory.get(key, ["1.0"])[0]) == 1.0
                              for key in ("aw_ready", "w_ready", "b_valid"))
    inputs.errors = stimulus["errors"]
    inputs.end = int(config["cycles"])
    for key in ("read_wait", "write_wait"):
        if key in end:
            setattr(inputs, key, number(end[key][0], where="mon_end.txt"))
        else:
            problems.append(f"mon_end.txt has no {key}")

    # Replay the monitor files through the model
    replay = model.Model(build)
    run = replay.replay(inputs)
    binned = sum(int((frame.evaluate()["cause"] == 0).sum()) for frame in run.frames
                 if frame.words)
    accepted = sum(len(frame.words) for frame in run.frames)
    log(f"  {len(inputs.takes)} records taken, {accepted} accepted into banks, {binned} binned")
    log(f"  {len(inputs.accesses)} APB accesses: {run.exact} reads exact, {run.bounded} counter "
        "reads within the specification's range")
    log(f"  counter identities checked: {run.identities}")
    log(f"  {run.images} bank images compared, {run.image_words} words")
    log(f"  swaps {len(run.swaps)}, clears {len(run.clears)}")
    for clear in run.clears:
        if clear["end"] is not None:
            bursts = clear["size"] // model.CLEAR_BYTES
            took = clear["end"] - clear["start"]
            bound = f", bound {int(clear['bound'])}" if "bound" in clear else ""
            log(f"    clear of bank {clear['bank']}: {bursts} bursts in {took} cycles, "
                f"{took / bursts:.1f} cycles per burst, "
                f"{model.STATE_NAMES[clear['state']]}{bound}")
    if run.drain_margin is not None:
        log(f"  drain bound: {run.drains} closes, least margin {run.drain_margin} cycles "
            f"(Lr {inputs.read_wait}, Lw {inputs.write_wait})")
    for text in run.notes:
        log(f"  {text}")
    problems += run.failures

    # Let a target case measure its figure
    case = load_case(config["name"])
    if case is not None and hasattr(case, "measure"):
        for text in case.measure(run, build, inputs):
            if text.startswith("FAIL"):
                problems.append(text)
            log(f"  {text}")

    for text in problems[:30]:
        log(f"  {text}")
    if len(problems) > 30:
        log(f"  ... {len(problems) - 30} more")
    status = "PASS" if not problems else "FAIL"
    log(f"{status} {config['name']} ({time.perf_counter() - start:.1f} s)")
    return not problems


def main():
    parser = argparse.ArgumentParser(description="Check a histogrammer test folder.")
    parser.add_argument("folder")
    args = parser.parse_args()
    try:
        passed = check(args.folder)
    except (FolderError, model.ModelError) as error:
        log(f"FAIL {os.path.basename(os.path.normpath(args.folder))}: {error}")
        passed = False
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
