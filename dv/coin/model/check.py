#!/usr/bin/env python3
"""Coincidence processor test checker."""

import argparse
import importlib.util
import os
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
CASES = os.path.join(REPO, "dv", "tests", "cases", "coin")
sys.path.insert(0, HERE)

import thy_coin_model as model
from thy_coin_model import Access, Build, Command


class FolderError(Exception):
    pass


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
            if len(words) not in shapes:
                raise FolderError(f"{name}:{number}: cannot parse '{line.strip()}'")
            result.append((number, words))
    return result


def number(text, base=10, where=""):
    try:
        return int(text, base)
    except ValueError:
        raise FolderError(f"{where}: '{text}' is not a number") from None


def read_config(folder):
    config = {}
    for line_number, words in rows(folder, "test.cfg", (3,)):
        if words[1] != "=":
            raise FolderError(f"test.cfg:{line_number}: expected key = value")
        config[words[0]] = words[2]
    for key in ("name", "build", "seed", "cycles", "watchdog"):
        if key not in config:
            raise FolderError(f"test.cfg has no {key}")
    return config


def read_stimulus(folder):
    resets = [(number(w[0], where=f"reset.txt:{n}"), number(w[1], where=f"reset.txt:{n}"))
              for n, w in rows(folder, "reset.txt", (2,))]
    streams = [(number(w[0], where=f"streams.txt:{n}"), number(w[1], where=f"streams.txt:{n}"),
                number(w[2], 16, f"streams.txt:{n}")) for n, w in rows(folder, "streams.txt", (3,))]
    sink = [(number(w[0], where=f"sink.txt:{n}"), number(w[1], where=f"sink.txt:{n}"))
            for n, w in rows(folder, "sink.txt", (2,))]
    syncs = [number(w[0], where=f"sync.txt:{n}") for n, w in rows(folder, "sync.txt", (1,))]
    commands = []
    for n, w in rows(folder, "apb.txt", (3, 5, 6)):
        where = f"apb.txt:{n}"
        cycle = number(w[0], where=where)
        kind = w[1]
        if kind == "W" and len(w) == 5:
            commands.append(Command(cycle, "W", number(w[2], 16, where), number(w[3], 16, where),
                                    number(w[4], 16, where), line=n))
        elif kind == "R" and len(w) == 3:
            commands.append(Command(cycle, "R", number(w[2], 16, where), line=n))
        elif kind == "P" and len(w) == 6:
            commands.append(Command(cycle, "P", number(w[2], 16, where),
                                    mask=number(w[3], 16, where), value=number(w[4], 16, where),
                                    limit=number(w[5], where=where), line=n))
        else:
            raise FolderError(f"{where}: cannot parse the access")
    return resets, streams, sink, syncs, commands


def read_monitors(folder):
    end = {}
    path = os.path.join(folder, "mon_end.txt")
    if not os.path.exists(path):
        raise FolderError("mon_end.txt is missing")
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) >= 2:
                end[words[0]] = words[1:]
    resets = [(number(w[0], where=f"mon_reset.txt:{n}"), number(w[1], where=f"mon_reset.txt:{n}"))
              for n, w in rows(folder, "mon_reset.txt", (2,))]
    takes = [(number(w[0], where=f"mon_take.txt:{n}"), number(w[1], where=f"mon_take.txt:{n}"),
              number(w[2], 16, f"mon_take.txt:{n}")) for n, w in rows(folder, "mon_take.txt", (3,))]
    syncs = [number(w[0], where=f"mon_sync.txt:{n}") for n, w in rows(folder, "mon_sync.txt", (1,))]
    records = [(number(w[0], where=f"mon_record.txt:{n}"), number(w[1], 16, f"mon_record.txt:{n}"))
               for n, w in rows(folder, "mon_record.txt", (2,))]
    sink = [(number(w[0], where=f"mon_sink.txt:{n}"), number(w[1], where=f"mon_sink.txt:{n}"))
            for n, w in rows(folder, "mon_sink.txt", (2,))]
    accesses = []
    for n, w in rows(folder, "mon_apb.txt", (5, 6)):
        where = f"mon_apb.txt:{n}"
        cycle = number(w[0], where=where)
        if w[1] == "W" and len(w) == 6:
            accesses.append(Access(cycle, True, number(w[2], 16, where), number(w[3], 16, where),
                                   number(w[4], 16, where), pslverr=number(w[5], where=where)))
        elif w[1] == "R" and len(w) == 5:
            accesses.append(Access(cycle, False, number(w[2], 16, where),
                                   rdata=number(w[3], 16, where),
                                   pslverr=number(w[4], where=where)))
        else:
            raise FolderError(f"{where}: expected a write of 6 fields or a read of 5")
    return end, resets, takes, syncs, records, sink, accesses


def compare_ports(stimulus, monitors, build, config):
    """Return the differences between what the testbench was told to drive and what it saw."""
    resets, streams, sink, syncs, _ = stimulus
    end, seen_resets, takes, seen_syncs, _, seen_sink, _ = monitors
    problems = []
    spans = model.Resets([(start, start + length - 1) for start, length in resets])
    if seen_resets != spans.spans:
        problems.append(f"mon_reset.txt shows {seen_resets}, reset.txt asks for {spans.spans}")
    expected = model.take_cycles(streams, spans, build.n_streams)
    if sorted(takes) != sorted(expected):
        missing = sorted(set(expected) - set(takes))
        extra = sorted(set(takes) - set(expected))
        for cycle, stream, _ in missing[:3]:
            problems.append(f"single of stream {stream} due at {cycle} was not taken then "
                            "(a port must be ready out of reset)")
        for cycle, stream, _ in extra[:3]:
            problems.append(f"stream {stream} took an unexpected single at {cycle}")
        problems.append(f"{len(missing)} takes missing, {len(extra)} unexpected")
    if sorted(seen_syncs) != sorted(set(syncs)):
        problems.append("mon_sync.txt differs from sync.txt")
    wanted = model.Levels(sink)
    driven = model.Levels(seen_sink)
    if (wanted.cycles, wanted.values) != (driven.cycles, driven.values):
        problems.append("mon_sink.txt differs from sink.txt")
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
    spec = importlib.util.spec_from_file_location(f"coin_case_{name}", path)
    case = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(case)
    return case


def check(folder):
    start = time.perf_counter()
    config = read_config(folder)
    build = Build.named(config["build"])
    log(f"check {config['name']}: build {build.name}, seed {config['seed']}")
    stimulus = read_stimulus(folder)
    monitors = read_monitors(folder)
    problems = compare_ports(stimulus, monitors, build, config)

    # Run the model on what the ports saw
    _, seen_resets, takes, seen_syncs, records, seen_sink, seen_apb = monitors
    accesses, errors = model.align_apb(stimulus[4], seen_apb)
    problems += errors
    trace = model.Trace(model.Resets(seen_resets), sorted(takes, key=lambda t: (t[0], t[1])),
                        sorted(seen_syncs), model.Levels(seen_sink), model.ApbReplay(accesses),
                        records, int(config["cycles"]))
    run = model.Model(build).run(trace)
    log(f"  {len(takes)} singles taken, {len(seen_apb)} APB accesses, {len(records)} records")
    prompt = len(run.records[model.PROMPT])
    delayed = len(run.records[model.DELAYED])
    log(f"  records: {run.matched} match, {prompt} prompt and {delayed} delayed predicted")
    log(f"  register reads: {run.exact} exact, {run.bounded} within the specification's range")
    log(f"  counter identities checked: {run.identities}")
    if run.worst_margin is None:
        log("  latency bound: no record with the sink ready from C0 on")
    else:
        log(f"  latency bound: {run.checked_bounds} records, worst margin "
            f"{run.worst_margin} cycles")
        if run.backlogged:
            log(f"  latency bound: {run.backlogged} records past the bound read from the ports, "
                "where the merge falls behind or the sink stalled, within the general bound, "
                f"least margin {run.backlog_margin} cycles")
    if run.early_margin is not None:
        log(f"  earliest close: {run.early_checked} records, least margin {run.early_margin} "
            "cycles")
    problems += run.failures
    problems += [f"undecided: {text}" for text in run.undecided]
    for text in run.notes:
        log(f"  {text}")

    # Let a target case measure its figure
    case = load_case(config["name"])
    if case is not None and hasattr(case, "measure"):
        for text in case.measure(run, build):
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
    parser = argparse.ArgumentParser(description="Check a coincidence processor test folder.")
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
