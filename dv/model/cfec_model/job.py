from dataclasses import dataclass, field

import numpy as np

from .code import LINK_DL, code_params, construct
from .decision import STATUS_CRC_FAIL, STATUS_OK, check_paths, select_path
from .decoder import NO_FLIP, NOT_STOPPED, FixedDecoder
from .encoder import encode
from . import pbch
from .ratematch import recover, scale_llrs
from .timing import attempt_cycles, decode_timing, leaf_update_cycles

ST_OK = 0x00
ST_CRC_FAIL = 0x01
ST_DESC_READ_ERR = 0x02
ST_LLR_READ_ERR = 0x03
ST_WRITE_ERR = 0x04
ST_PARAM_ERR = 0x05
ST_LENGTH_ERR = 0x06
ST_TIMEOUT = 0x07
ST_UNSUPPORTED = 0x08
ST_MISSING_FRAME = 0x09
ST_TABLE_ERR = 0x0A
ST_CAND_ERR = 0x0B
ST_EARLY_TERM = 0x0C

RING_DECODE = 0
RING_BLIND = 1
RING_ENCODE = 2

KIND_DCI = 0                  # blind descriptor word 1 [31:30]
KIND_PBCH = 1

CANDIDATES_MAX = 64
RETRIES_MAX = 8
CYCLES_MAX = 65535

# Descriptor and table-entry faults that make a field out of range
DESCRIPTOR_FIELD_FAULTS = ("in_misalign", "in_high", "out_misalign", "out_high", "reserved")
ENTRY_FIELD_FAULTS = ("entry_reserved", "llr_misalign", "llr_high")


@dataclass
class Burst:
    """One entry of a PBCH burst table."""
    llrs: np.ndarray = None       # 864 raw LLRs
    offset: int = 0               # half frames after the first burst
    faults: list = field(default_factory=list)

    def has_fault(self, kind):
        return any(entry[0] == kind for entry in self.faults)


@dataclass
class TailEntry:
    t: int = 0
    s: tuple = ()
    forks: int = 0
    position: int = 0             # TAIL_ET: P
    threshold: int = 0            # TAIL_ET: THETA


@dataclass
class Registers:
    rnti: list = field(default_factory=lambda: [(0, False)] * 8)
    scale_factor: int = 1
    scale_shift: int = 0
    stream_timeout: int = 0
    tail: list = field(default_factory=lambda: [TailEntry() for _ in range(16)])

    def rnti_table(self, mask):
        return [(value, bool(enable) and bool((mask >> entry) & 1))
                for entry, (value, enable) in enumerate(self.rnti)]


@dataclass
class Job:
    link: int
    a: int
    e: int
    ring: int = RING_DECODE
    tag: int = 0
    src_stream: int = 0
    rnti_mask: int = 0xFF
    tail_en: int = 0
    tail_idx: int = 0
    scale_ovr: int = 0
    factor: int = 1
    shift: int = 0
    stream_tag: int = 0
    llrs: np.ndarray = None
    faults: list = field(default_factory=list)
    note: str = ""
    candidates: list = field(default_factory=list)
    rnti: int = 0                 # encode: scrambles the CRC (downlink)
    payload: np.ndarray = None    # encode: payload bits
    source: int = 0               # decode: tag of the encode job whose codeword it carries
    sent_rnti: int = None         # decode: RNTI of the codeword the LLRs were made from
    retries: int = 0              # word 1 [15:12]; decode: RETRIES, other rings: reserved
    early_term: int = 0           # word 1 [11]; blind: ET_EN, other rings: reserved
    kind: int = KIND_DCI          # blind: word 1 [31:30]
    bursts: list = field(default_factory=list)    # PBCH: burst table
    cell_id: int = 0              # PBCH: word 1 [25:16]
    l_max: int = 1                # PBCH: word 1 [27:26], 0: 4, 1: 8, 2: 64
    hypotheses: int = 0xFFFF      # PBCH: word 3 [15:0], bit t enables t0 = t

    def fault(self, kind):
        """Arguments of the first fault of this kind, or None."""
        for entry in self.faults:
            if entry[0] == kind:
                return tuple(entry[1:])
        return None

    def has_fault(self, kind):
        return self.fault(kind) is not None


@dataclass
class Result:
    status: int
    rnti_hit: int = 0
    rnti_idx: int = 0
    rnti: int = 0
    path: int = 0
    metric: int = 0
    payload: np.ndarray = None
    blocks: list = field(default_factory=list)
    entries: list = field(default_factory=list)
    cand_pass: int = 0
    attempt: int = 0              # ATTEMPT
    cycles: int = 0               # CYCLES, saturated
    retries_run: int = 0          # retry decodes of the job, each one STAT_RETRIES count
    attempts: list = field(default_factory=list)    # block outcomes of every attempt, as run
    t0: int = 0                   # PBCH: half frame of the first burst
    combined: int = 0             # PBCH: bursts combined in the passing group
    groups: int = 0               # PBCH: groups decoded, the one reported included
    group_trail: list = field(default_factory=list)  # PBCH: outcome of every group, in order

    @property
    def retry_ok(self):
        """The job counts in STAT_RETRY_OK."""
        return self.status == ST_OK and self.attempt > 0

    @property
    def early_terms(self):
        """Candidates of a blind search that count in STAT_EARLY_TERM."""
        return sum(entry.status == ST_EARLY_TERM for entry in self.entries)


_cycle_cache = {}
_stop_cache = {}


def schedule_cycles(schedule, log2n, paths):
    """Decode cycles of attempt 0 of one code block."""
    key = (tuple(schedule), log2n, paths)
    if key not in _cycle_cache:
        _cycle_cache[key] = decode_timing(schedule, log2n, paths)[0]
    return _cycle_cache[key]


def stop_cycles(schedule, log2n, paths):
    """Decode cycles of a block stopped at each leaf by early termination."""
    key = (tuple(schedule), log2n, paths)
    if key not in _stop_cache:
        _stop_cache[key] = leaf_update_cycles(schedule, log2n, paths)
    return _stop_cache[key]


def block_decoder(construction, paths, fast=False, tail=None, check=True, stop=None):
    """Decoder of one code, with stop as (P, THETA) for early termination."""
    tail_t, tail_s = (tail.t, tail.s) if tail is not None else (0, ())
    forks = tail.forks if tail is not None else 0
    position, threshold = stop if stop is not None else (0, 0)
    return FixedDecoder(construction, paths, fast=fast, tail_t=tail_t, tail_s=tail_s,
                        check=check, fork_cap=forks, stop_position=position,
                        stop_threshold=threshold)


def decode_attempts(decoder, buffers, rnti_table, block=0, attempts=0, flip_steps=None,
                    trace=False):
    """One attempt of one code block for several frames side by side, from their recovered
    LLRs (B, N).

    attempts and flip_steps hold one value for all frames or one per frame, with NO_FLIP for
    attempt 0. Each outcome holds the flip list built by its attempt as (step, gap) pairs. A
    block stopped by early termination has the number of its last leaf in "stopped", no path
    chosen, and the cycles up to that leaf's update.
    """
    construction = decoder.construction
    batch = len(buffers)
    attempts = np.broadcast_to(np.asarray(attempts, dtype=np.int64), (batch,))
    steps = np.broadcast_to(np.asarray(NO_FLIP if flip_steps is None else flip_steps,
                                       dtype=np.int64), (batch,))
    if np.any((attempts == 0) != (steps == NO_FLIP)):
        raise ValueError("attempts %r with flip steps %r" % (list(attempts), list(steps)))
    decoder.trace = [] if trace else None
    decoder.stats = {"fork_steps": 0, "leaves": 0}
    result = decoder.decode(buffers, None if flip_steps is None else steps)
    passed, rnti_index, rnti_value, payload = check_paths(construction, result["u"], rnti_table,
                                                          block)
    choice = select_path(passed, result["live"], result["metric"])
    stopped = result["stopped"]
    choice = np.where(stopped == NOT_STOPPED, choice, -1)
    stats = dict(decoder.stats)
    base = schedule_cycles(decoder.schedule, decoder.log2n, decoder.paths)
    outcomes = []
    for frame in range(batch):
        count = int(result["flip_count"][frame])
        flip_list = [(int(step), int(gap)) for step, gap in
                     zip(result["flip_steps"][frame, :count], result["flip_gaps"][frame, :count])]
        attempt = int(attempts[frame])
        leaf = int(stopped[frame])
        if leaf == NOT_STOPPED:
            cycles = attempt_cycles(base, attempt)
        else:
            cycles = stop_cycles(decoder.schedule, decoder.log2n, decoder.paths)[leaf]
        outcomes.append({"passed": passed[frame], "live": result["live"][frame],
                         "metric": result["metric"][frame], "choice": int(choice[frame]),
                         "rnti_index": rnti_index[frame], "rnti_value": rnti_value[frame],
                         "payload": payload[frame], "u": result["u"][frame],
                         "stats": dict(stats), "channel": buffers[frame],
                         "construction": construction, "schedule": decoder.schedule,
                         "trace": decoder.trace if frame == 0 else None, "block": block,
                         "attempt": attempt, "flip_step": int(steps[frame]),
                         "flip_list": flip_list, "fork_count": result["fork_count"],
                         "cycles": cycles, "stopped": leaf,
                         "accumulated": int(result["accumulated"][frame])})
    return outcomes


def decode_block(decoder, buffer, rnti_table, block=0, attempt=0, flip_step=None, trace=False):
    """One attempt of one code block from its recovered LLRs (N,).

    Attempt 0 takes no flip step, and retry r takes entry r - 1 of attempt 0's flip list.
    """
    if (attempt == 0) != (flip_step is None):
        raise ValueError("attempt %d with flip step %r" % (attempt, flip_step))
    return decode_attempts(decoder, buffer[None, :], rnti_table, block, attempt, flip_step,
                           trace)[0]


def decode_blocks(params, channel_llrs, paths, rnti_table, fast=False, tail=None, check=True,
                  trace=False):
    """Attempt 0 of each code block of a job from its 6-bit LLRs in arrival order."""
    return decode_frames(params, [channel_llrs], paths, rnti_table, fast=fast, tail=tail,
                         check=check, trace=trace)[0]


def decode_frames(params, channels, paths, rnti_table, fast=False, tail=None, check=True,
                  trace=False, stop=None):
    """decode_blocks of several frames of one code, decoded side by side.

    Every frame is decoded as it would be alone, because the decoder keeps the
    frames of a batch apart. A trace covers the whole batch and is handed out
    with the outcomes of the first frame only. stop is (P, THETA) of early
    termination, for blind-search candidates only.
    """
    decoder = block_decoder(construct(params), paths, fast, tail, check, stop)
    frames = [[] for _ in channels]
    for block in range(params.blocks):
        buffers = np.stack([
            recover(channel[block * params.e_block:(block + 1) * params.e_block], params.n,
                    params.mode, params.link) for channel in channels])
        for outcomes, outcome in zip(frames, decode_attempts(decoder, buffers, rnti_table, block,
                                                             trace=trace)):
            outcomes.append(outcome)
    return frames


def retry_due(outcome, first, retries):
    """A failed block can take one more attempt."""
    attempt = outcome["attempt"]
    return (attempt < retries and attempt < len(first["flip_list"])
            and outcome["stopped"] == NOT_STOPPED)


def decode_retries(firsts, retries, rnti_table, paths, fast=False, tail=None, check=True,
                   trace=False):
    """Final outcome of each code block and every attempt run, in the order they ran, of
    several jobs of one code, from the outcomes of attempt 0 of their blocks.

    After the decision over all blocks of a job, its first failing block is retried when it
    has a retry left, and otherwise the blocks are final. A retry depends only on the LLRs and
    the flip list of attempt 0, so every attempt due for a block is decoded in one batch, and
    the attempts after the first one that passes are dropped.
    """
    jobs = []
    for first in firsts:
        for outcome in first:
            outcome["block_flip_list"] = outcome["flip_list"]
        jobs.append((first, list(first), list(first)))
    decoder = None
    while True:
        # attempts due for the first failing block of each job, by block number
        due = {}
        for number, (first, outcomes, _) in enumerate(jobs):
            failing = [index for index, outcome in enumerate(outcomes) if outcome["choice"] < 0]
            if not failing or not retry_due(outcomes[failing[0]], first[failing[0]],
                                            retries[number]):
                continue
            index = failing[0]
            flips = first[index]["flip_list"]
            for attempt in range(outcomes[index]["attempt"] + 1,
                                 min(retries[number], len(flips)) + 1):
                due.setdefault(first[index]["block"], []).append(
                    (number, index, attempt, flips[attempt - 1][0]))
        if not due:
            return [(outcomes, attempts) for _, outcomes, attempts in jobs]
        if decoder is None:
            decoder = block_decoder(firsts[0][0]["construction"], paths, fast, tail, check)

        tried = {}
        for block, items in due.items():
            # a trace covers one decode
            for batch in ([item] for item in items) if trace else [items]:
                starts = [jobs[number][0][index] for number, index, _, _ in batch]
                buffers = np.stack([start["channel"] for start in starts])
                outcomes = decode_attempts(decoder, buffers, rnti_table, block,
                                           [item[2] for item in batch],
                                           [item[3] for item in batch], trace)
                for (number, index, _, _), start, outcome in zip(batch, starts, outcomes):
                    outcome["block_flip_list"] = start["flip_list"]
                    tried.setdefault(number, []).append((index, outcome))

        # attempts up to the first that passes
        for number, outcomes in tried.items():
            _, final, attempts = jobs[number]
            for index, outcome in outcomes:
                final[index] = outcome
                attempts.append(outcome)
                if outcome["choice"] >= 0:
                    break


def decode_with_retries(params, channel_llrs, paths, rnti_table, retries, fast=False, tail=None,
                        check=True, trace=False):
    """decode_retries of one job from its 6-bit LLRs in arrival order."""
    first = decode_blocks(params, channel_llrs, paths, rnti_table, fast, tail, check, trace)
    return decode_retries([first], [retries], rnti_table, paths, fast, tail, check, trace)[0]


def blind_count(job):
    """Candidate count written in word 1 of a blind descriptor."""
    override = job.fault("count")
    return len(job.candidates) if override is None else int(override[0])


def pbch_count(job):
    """Burst count written in word 1 of a PBCH descriptor."""
    override = job.fault("count")
    return len(job.bursts) if override is None else int(override[0])


def pbch_precheck(job):
    """PARAM_ERR for a PBCH descriptor out of range, or None. Address and reserved faults are
    checked by the caller."""
    if job.retries or job.early_term or job.tail_en or job.src_stream:
        return ST_PARAM_ERR
    if not 1 <= pbch_count(job) <= pbch.BURSTS_MAX:
        return ST_PARAM_ERR
    if not 0 <= job.cell_id <= pbch.CELL_ID_MAX or not 0 <= job.l_max < len(pbch.L_MAX_VALUES):
        return ST_PARAM_ERR
    if not job.hypotheses & 0xFFFF:
        return ST_PARAM_ERR
    return None


def job_precheck(job, supported_tail=True, supported_segmentation=True, supported_encoder=True,
                 supported_pbch=True):
    """Status of a descriptor that never decodes or encodes, or None.

    With supported_pbch off the KIND field is reserved, as in the RTL today, so a PBCH
    descriptor is a PARAM_ERR.
    """
    stream = job.ring == RING_DECODE and job.src_stream
    for kind in DESCRIPTOR_FIELD_FAULTS:
        if job.has_fault(kind) and not (stream and kind.startswith("in_")):
            return ST_PARAM_ERR
    if job.ring == RING_BLIND and job.kind != KIND_DCI:
        if job.kind != KIND_PBCH or not supported_pbch:
            return ST_PARAM_ERR
        return pbch_precheck(job)
    if job.ring == RING_BLIND:
        if job.retries or not 1 <= blind_count(job) <= CANDIDATES_MAX:
            return ST_PARAM_ERR
        if job.tail_en and not supported_tail:
            return ST_UNSUPPORTED
        return None
    if job.retries and (job.ring != RING_DECODE or job.retries > RETRIES_MAX):
        return ST_PARAM_ERR
    if job.early_term:
        return ST_PARAM_ERR
    params = code_params(job.link, job.a, job.e)
    if not params.valid:
        return ST_PARAM_ERR
    if job.ring == RING_ENCODE:
        return None if supported_encoder else ST_UNSUPPORTED
    if params.segmented and not supported_segmentation:
        return ST_UNSUPPORTED
    if job.tail_en and not supported_tail:
        return ST_UNSUPPORTED
    return None


def candidate_precheck(candidate):
    """PARAM_ERR for a table entry out of range, or None."""
    if any(candidate.has_fault(kind) for kind in ENTRY_FIELD_FAULTS):
        return ST_PARAM_ERR
    if not code_params(LINK_DL, candidate.a, candidate.e).valid:
        return ST_PARAM_ERR
    return None


def decode_inputs(job, registers):
    """Code, scaled LLRs, tail entry and RNTI table of a decode job."""
    params = code_params(job.link, job.a, job.e)
    if job.scale_ovr:
        factor, shift = job.factor, job.shift
    else:
        factor, shift = registers.scale_factor, registers.scale_shift
    channel = scale_llrs(job.llrs, factor, shift)
    tail = registers.tail[job.tail_idx] if job.tail_en else None
    table = registers.rnti_table(job.rnti_mask) if job.link == LINK_DL else None
    return params, channel, tail, table


def decode_job(job, registers, paths, fast=False, supported_tail=True,
               supported_segmentation=True, check=True, trace=False):
    status = job_precheck(job, supported_tail, supported_segmentation)
    if status is not None:
        return Result(status=status)
    params, channel, tail, table = decode_inputs(job, registers)
    outcomes, attempts = decode_with_retries(params, channel, paths, table, job.retries,
                                             fast=fast, tail=tail, check=check, trace=trace)
    return job_result(job, params, outcomes, attempts)


def decode_jobs(jobs, registers, paths, fast=False, check=True, stop=None):
    """decode_job of every job, with the jobs of one code, tail entry and RNTI table decoded
    side by side.

    stop is (P, THETA) of early termination, which the candidates of a blind search take from
    their descriptor, and None for decode jobs.
    """
    results = [None] * len(jobs)
    groups = {}
    for number, job in enumerate(jobs):
        status = job_precheck(job)
        if status is not None:
            results[number] = Result(status=status)
            continue
        params, channel, tail, table = decode_inputs(job, registers)
        entry = None if tail is None else (tail.t, tuple(tail.s), tail.forks)
        key = (params, entry, None if table is None else tuple(table))
        groups.setdefault(key, (params, tail, table, []))[3].append((number, channel))
    for params, tail, table, members in groups.values():
        frames = decode_frames(params, [channel for _, channel in members], paths, table,
                               fast=fast, tail=tail, check=check, stop=stop)
        finals = decode_retries(frames, [jobs[number].retries for number, _ in members], table,
                                paths, fast=fast, tail=tail, check=check)
        for (number, _), (outcomes, attempts) in zip(members, finals):
            results[number] = job_result(jobs[number], params, outcomes, attempts)
    return results


def job_result(job, params, outcomes, attempts):
    """Completion of a decode job from the final outcomes of its code blocks and the attempts
    that ran."""
    cycles = min(sum(outcome["cycles"] for outcome in attempts), CYCLES_MAX)
    attempt = max(outcome["attempt"] for outcome in outcomes)
    retries_run = sum(outcome["attempt"] > 0 for outcome in attempts)
    if any(outcome["stopped"] != NOT_STOPPED for outcome in outcomes):
        return Result(status=ST_EARLY_TERM, blocks=outcomes, cycles=cycles, attempts=attempts)
    if any(outcome["choice"] < 0 for outcome in outcomes):
        return Result(status=ST_CRC_FAIL, blocks=outcomes, attempt=attempt, cycles=cycles,
                      retries_run=retries_run, attempts=attempts)

    # the record reports the last code block's path and metric
    last = outcomes[-1]
    choice = last["choice"]
    pieces = [outcome["payload"][outcome["choice"]] for outcome in outcomes]
    payload = np.concatenate(pieces)[params.filler:].astype(np.uint8)
    result = Result(status=ST_OK, path=choice, metric=int(last["metric"][choice]),
                    payload=payload, blocks=outcomes, attempt=attempt, cycles=cycles,
                    retries_run=retries_run, attempts=attempts)
    if job.link == LINK_DL:
        result.rnti_hit = 1
        result.rnti_idx = int(last["rnti_index"][choice])
        result.rnti = int(last["rnti_value"][choice])
    return result


def encode_job(job):
    """Completion of an encode descriptor, with the codeword as its payload."""
    status = job_precheck(job)
    if status is None and job.has_fault("llr_read"):
        status = ST_LLR_READ_ERR
    if status is None and job.has_fault("payload_write"):
        status = ST_WRITE_ERR
    if status is not None:
        return Result(status=status)
    codeword, _, _ = encode(job.link, job.a, job.e, job.payload, job.rnti)
    return Result(status=ST_OK, payload=codeword.astype(np.uint8))


def blind_search(job, registers, paths, fast=False, check=True, supported_tail=True,
                 supported_pbch=True):
    """Descriptor result of a blind search with one entry per candidate.

    A table_read fault names the first entry read with an error. That entry
    and every later one get TABLE_ERR. With ET_EN the candidates take P and THETA
    of entry TAIL_IDX, with or without TAIL_EN and in every build. A descriptor of the PBCH
    kind goes to pbch_search.
    """
    if job.kind != KIND_DCI:
        return pbch_search(job, registers, paths, fast=fast, check=check,
                           supported_pbch=supported_pbch)
    status = job_precheck(job, supported_tail)
    if status is not None:
        return Result(status=status)
    stop = None
    if job.early_term:
        entry = registers.tail[job.tail_idx]
        stop = (entry.position, entry.threshold)
    table_fault = job.fault("table_read")
    first_bad = int(table_fault[0]) if table_fault is not None else len(job.candidates)
    entries = []
    decodes = {}
    for index, candidate in enumerate(job.candidates):
        if index >= first_bad:
            entries.append(Result(status=ST_TABLE_ERR))
            continue
        status = candidate_precheck(candidate)
        if status is None and candidate.has_fault("llr_read"):
            status = ST_LLR_READ_ERR
        if status is not None:
            entries.append(Result(status=status))
            continue
        entries.append(None)
        decodes[index] = Job(link=LINK_DL, a=candidate.a, e=candidate.e, rnti_mask=job.rnti_mask,
                             scale_ovr=job.scale_ovr, factor=job.factor, shift=job.shift,
                             tail_en=job.tail_en, tail_idx=job.tail_idx, llrs=candidate.llrs)
    decoded = decode_jobs(list(decodes.values()), registers, paths, fast=fast, check=check,
                          stop=stop)
    for index, result in zip(decodes, decoded):
        entries[index] = result

    passed = sum(entry.status == ST_OK for entry in entries)
    cycles = min(sum(entry.cycles for entry in entries), CYCLES_MAX)
    status = ST_OK
    if any(entry.status not in (ST_OK, ST_CRC_FAIL, ST_EARLY_TERM) for entry in entries):
        status = ST_CAND_ERR
    if job.has_fault("result_write"):
        status = ST_WRITE_ERR
    return Result(status=status, entries=entries, cand_pass=passed, cycles=cycles)


def pbch_entry_error(job):
    """PARAM_ERR for a burst table out of range, or None."""
    previous = -1
    for burst in job.bursts:
        if any(burst.has_fault(kind) for kind in ENTRY_FIELD_FAULTS):
            return ST_PARAM_ERR
        if burst.offset <= previous or burst.offset >= pbch.HALF_FRAMES:
            return ST_PARAM_ERR
        if previous < 0 and burst.offset != 0:
            return ST_PARAM_ERR
        previous = burst.offset
    return None


def pbch_search(job, registers, paths, fast=True, check=True, supported_pbch=True,
                zero_rule=True):
    """Completion of a PBCH descriptor.

    The groups are decoded in the order of their lowest t0 and the first outcome in that
    order is reported. A table_read fault fails the table read, which every group needs. An
    llr_read fault names the group, counted from 0 in group order, whose load fails. Only the
    groups up to the one reported are decoded, because later ones cannot change the result.
    """
    status = job_precheck(job, supported_pbch=supported_pbch)
    if status is not None:
        return Result(status=status)
    if job.has_fault("table_read"):
        return Result(status=ST_TABLE_ERR)
    status = pbch_entry_error(job)
    if status is not None:
        return Result(status=status)

    if job.scale_ovr:
        factor, shift = job.factor, job.shift
    else:
        factor, shift = registers.scale_factor, registers.scale_shift
    l_max = pbch.L_MAX_VALUES[job.l_max]
    offsets = [burst.offset for burst in job.bursts]
    raw = np.stack([np.asarray(burst.llrs, dtype=np.int64) for burst in job.bursts])
    groups = pbch.group_hypotheses(job.hypotheses, offsets, job.cell_id, l_max)
    failing = job.fault("llr_read")
    failing = int(failing[0]) if failing is not None else len(groups)

    decoder = block_decoder(pbch.pbch_construction(), paths, fast=fast, check=check)
    per_group = schedule_cycles(decoder.schedule, decoder.log2n, decoder.paths)
    trail = []
    result = None
    for index, group in enumerate(groups):
        if index == failing:
            trail.append(ST_LLR_READ_ERR)
            result = Result(status=ST_LLR_READ_ERR)
            break
        channel, _ = pbch.combine(raw[:group.bursts], group.masks, factor, shift)
        decoded = decoder.decode(channel[None, :])
        choice, t0, payload = pbch.decide(decoded, pbch.member_flags(group.members),
                                          job.cell_id, l_max, zero_rule)
        if choice[0] < 0:
            trail.append(ST_CRC_FAIL)
            continue
        trail.append(ST_OK)
        slot = int(choice[0])
        result = Result(status=ST_OK, path=slot, metric=int(decoded["metric"][0, slot]),
                        payload=payload[0].astype(np.uint8), t0=int(t0[0]),
                        combined=group.bursts)
        break
    if result is None:
        result = Result(status=ST_CRC_FAIL)
    decoded_groups = sum(outcome != ST_LLR_READ_ERR for outcome in trail)
    result.groups = decoded_groups
    result.group_trail = trail
    result.cycles = min(decoded_groups * per_group, CYCLES_MAX)
    if result.status == ST_OK and job.has_fault("result_write"):
        result = Result(status=ST_WRITE_ERR, cycles=result.cycles, groups=decoded_groups,
                        group_trail=trail)
    return result


__all__ = ["Burst", "Job", "Registers", "Result", "TailEntry", "blind_search", "decode_job",
           "encode_job", "pbch_search",
           "decode_attempts", "decode_block", "decode_blocks", "decode_frames", "decode_jobs",
           "decode_retries", "decode_with_retries", "job_precheck", "candidate_precheck",
           "STATUS_OK", "STATUS_CRC_FAIL"]
