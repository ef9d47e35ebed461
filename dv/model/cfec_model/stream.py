from dataclasses import dataclass

from .job import (ST_LENGTH_ERR, ST_MISSING_FRAME, ST_PARAM_ERR, ST_TIMEOUT, ST_UNSUPPORTED)


@dataclass
class Frame:
    tag: int
    owner: int        # index of the job that the frame was made for
    length: int
    tlast: bool = True


def fault_args(job, kind):
    for fault in job.faults:
        if fault[0] == kind:
            return fault[1:]
    return None


def frames_sent(jobs):
    """Frames in the order the stream source sends them."""
    frames = []
    for number, job in enumerate(jobs):
        if job.ring != 0 or not job.src_stream:
            continue
        for fault in job.faults:
            if fault[0] == "stale_frame":
                frames.append(Frame(fault[1], -1, job.e))
            if fault[0] == "wrong_tag":
                frames.append(Frame(fault[1], -1, job.e))
        if fault_args(job, "frame_drop") is not None:
            continue
        length = job.e
        short = fault_args(job, "frame_short")
        long = fault_args(job, "frame_long")
        if short is not None:
            length = short[0]
        if long is not None:
            length = job.e + long[0]
        tlast = fault_args(job, "no_tlast") is None
        frames.append(Frame(job.stream_tag, number, length, tlast))
    return frames


def stream_outcomes(jobs, prestatus, timeout_enabled):
    """Stream status per job index: 'loaded', an error status, or absent.

    prestatus maps a job index to the status it has before loading (descriptor
    read error, parameter error, unsupported), or None.
    Returns (outcome per job index, count of stale frames drained).
    """
    frames = frames_sent(jobs)
    outcome = {}
    drops = 0
    position = 0
    for number, job in enumerate(jobs):
        if job.ring != 0 or not job.src_stream:
            continue
        if prestatus.get(number) == "desc_read":
            continue
        while True:
            if position >= len(frames):
                if not timeout_enabled:
                    raise ValueError("stream job %d would wait forever" % number)
                outcome[number] = ST_TIMEOUT
                break
            frame = frames[position]
            difference = (frame.tag - job.stream_tag) % 256
            if difference == 0:
                position += 1
                if prestatus.get(number) in (ST_PARAM_ERR, ST_UNSUPPORTED):
                    outcome[number] = prestatus[number]
                elif frame.length != job.e or not frame.tlast:
                    outcome[number] = ST_LENGTH_ERR
                else:
                    outcome[number] = "loaded"
                break
            if difference < 128:
                outcome[number] = ST_MISSING_FRAME
                break
            position += 1
            drops += 1
    if position != len(frames):
        raise ValueError("frames left unconsumed at the end of the case")
    return outcome, drops
