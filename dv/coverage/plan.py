#!/usr/bin/env python3
"""Turn the dry run of the test targets into a makefile of Verilator builds and runs.

Every test keeps the files, defines, parameters, plusargs and seed that make test
gives it. Tests whose compile arguments match share one build.
"""

import argparse
import hashlib
import os
import re
import shlex
import sys

RUNNER = "dv/scripts/run_sim.sh"


def read_commands(path):
    text = open(path).read().replace("\\\n", " ")
    commands = []
    for line in text.splitlines():
        if RUNNER not in line:
            continue
        line = line[line.index(RUNNER):]
        line = line.split(";", 1)[0]
        words = shlex.split(line)
        if len(words) < 5:
            sys.exit("cannot parse test command: " + line)
        name, _log_dir, seed, top = words[1:5]
        commands.append((name, seed, top, words[5:]))
    return commands


def random_init_patterns(form):
    """Word patterns of the simulator's random-initial-state option, from its make function
    called with the placeholders SEED and MODULE."""
    patterns = []
    for word in form.split():
        pattern = re.escape(word).replace("SEED", r"\S+").replace("MODULE", r"\S+")
        patterns.append(re.compile("^" + pattern + "$"))
    return patterns


def split_arguments(words, init_patterns):
    compile_args = []
    run_args = []
    index = 0
    while index < len(words):
        word = words[index]
        count = len(init_patterns)
        if count and index + count <= len(words) and all(
                pattern.match(words[index + offset]) for offset, pattern in enumerate(init_patterns)):
            # Verilator's own form of a random initial state
            run_args.append("+verilator+rand+reset+2")
            index += count
            continue
        if word == "-f":
            compile_args += [word, words[index + 1]]
            index += 2
            continue
        if word.startswith("+incdir+") or word.startswith("+define+") or word.startswith("-G"):
            compile_args.append(word)
        elif word.startswith("+"):
            run_args.append(word)
        elif word.startswith("-"):
            sys.exit("unknown simulator option in test command: " + word)
        else:
            compile_args.append(word)
        index += 1
    return compile_args, run_args


def source_files(compile_args):
    files = []
    index = 0
    while index < len(compile_args):
        word = compile_args[index]
        if word == "-f":
            listed = compile_args[index + 1]
            files.append(listed)
            for entry in open(listed).read().split():
                if not entry.startswith("+") and not entry.startswith("-"):
                    files.append(entry)
            index += 2
            continue
        if not word.startswith("+") and not word.startswith("-"):
            files.append(word)
        index += 1
    return files


def build_label(test_name, compile_args):
    digest = hashlib.sha1(" ".join(compile_args).encode()).hexdigest()[:8]
    stem = re.sub(r"-(large|small)$", "", test_name).split("-")[0]
    build = "small" if ("+define+CSW_SMALL" in compile_args or test_name.endswith("-small")) else "large"
    return "%s-%s-%s" % (stem, build, digest), build


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dry_run")
    parser.add_argument("out_dir")
    parser.add_argument("--expect", type=int, required=True, help="number of tests in make test")
    parser.add_argument("--random-init-form", default="",
                        help="the random-initial-state option with placeholders SEED and MODULE")
    options = parser.parse_args()
    init_patterns = random_init_patterns(options.random_init_form)

    commands = read_commands(options.dry_run)
    if len(commands) != options.expect:
        sys.exit("dry run gave %d test commands, make test has %d" % (len(commands), options.expect))

    builds = {}
    tests = []
    for name, seed, top, words in commands:
        compile_args, run_args = split_arguments(words, init_patterns)
        label, build = build_label(name, compile_args)
        builds.setdefault(label, (top, compile_args, build))
        tests.append((name, label, build, seed, run_args))

    out = options.out_dir
    lines = ["# Written by dv/coverage/plan.py from the test targets.", ""]
    lines.append("COV_BUILDS := " + " ".join(sorted(builds)))
    # The largest builds start first, because they set the length of the run.
    size = {label: len(source_files(compile_args)) for label, (_, compile_args, _) in builds.items()}
    order = sorted(tests, key=lambda test: -size[test[1]])
    lines.append("COV_RUNS := " + " ".join(test[0] for test in order))
    lines.append("")
    lines.append(".PHONY: all")
    lines.append("all: $(addprefix %s/results/,$(addsuffix .result,$(COV_RUNS)))" % out)
    lines.append("")
    lines.append("$(COV_RUNTIME): $(COV_SCRIPTS)")
    lines.append("\t+@$(COV_BUILD) runtime - %s" % out)
    lines.append("")
    for label, (top, compile_args, build) in sorted(builds.items()):
        binary = "%s/bin/%s/V%s" % (out, label, top)
        lines.append("%s: %s $(COV_RUNTIME) $(COV_SCRIPTS)" % (binary, " ".join(source_files(compile_args))))
        lines.append("\t+@$(COV_BUILD) %s %s %s %s" % (
            label, top, out, " ".join(shlex.quote(arg) for arg in compile_args)))
        lines.append("")
    for name, label, build, seed, run_args in tests:
        top = builds[label][0]
        binary = "%s/bin/%s/V%s" % (out, label, top)
        lines.append("%s/results/%s.result: %s" % (out, name, binary))
        lines.append("\t@$(COV_RUN) %s %s %s %s %s %s" % (
            name, build, out, binary, seed, " ".join(shlex.quote(arg) for arg in run_args)))
        lines.append("")
    with open(os.path.join(out, "runs.mk"), "w") as handle:
        handle.write("\n".join(lines))
    with open(os.path.join(out, "tests.txt"), "w") as handle:
        for name, label, build, seed, _ in tests:
            handle.write("%s %s %s %s\n" % (name, build, label, seed))


if __name__ == "__main__":
    main()
