//! od_trace_decode: decodes the trace of od_trace with the riscv-etrace crate and compares the
//! rebuilt instruction sequence with the retirement log of the same run.
//!
//! Usage: od_trace_decode --trace FILE --elf FILE --log FILE [--expect-lost N] [--ts]
//!
//! The trace is the byte stream of the trace port or buffer: packets in the Unformatted Trace &
//! Diagnostic Data Packet Encapsulation for RISC-V format (no source ID, no timestamp)
//! carrying Efficient Trace for RISC-V payloads with the encoder parameters of
//! the trace page (iaddress_lsb_p 1, ecause_width_p 7, differential addresses; with --ts a
//! 32-bit time field in format 3 packets, notime_p 0). The crate
//! decodes the packets and follows the program through the ELF. This program adds what the
//! trace page defines beyond the specification: the hardware-loop model (an instruction at the
//! end of a loop set up by LP.SETUP is presented to the tracer as a branch to the loop start),
//! and, for an interrupt trap packet, a clear of the branch map (the specification's reference
//! decoder clears it at every format 3 packet; the crate keeps it for an interrupt), done by
//! passing the tracer a support and a start packet at the handler address.
//!
//! The log has one line per retirement: cycle slot pc insn pc_wdata trap intr intr_cause mode
//! (hex). Expected sequence: the pc of every retirement with trap = 0, up to the first jump to
//! itself (the end of a program; a decoder takes it for the end of the trace). After a
//! support packet with qual_status trace_lost the decoded sequence must continue the log at a
//! later point.

use std::collections::HashMap;
use std::process::exit;

use riscv_etrace::binary::Binary;
use riscv_etrace::config::Parameters;
use riscv_etrace::instruction::{self, Instruction};
use riscv_etrace::packet::{self, encap, payload, sync, unit};
use riscv_etrace::tracer::{self, item, Tracer};

type Elf<'d> = riscv_etrace::binary::elf::Elf<
    'd,
    elf::ElfBytes<'d, elf::endian::LittleEndian>,
    elf::endian::LittleEndian,
    instruction::base::Set,
>;

/// One model loop: start and end of the body.
#[derive(Clone, Copy, Default)]
struct Loop {
    active: bool,
    start: u64,
    end: u64,
}

/// State of the loop model as the tracer walks the program.
#[derive(Clone, Copy)]
struct Model {
    loops: [Loop; 2],
    last_pc: Option<u64>,
    last_insn: Instruction,
    last_setup: Option<(usize, Loop)>,
    last_step: Option<usize>,
}

/// The program as the tracer sees it: the ELF, with the loop model of the trace page applied.
struct LoopBinary<'d> {
    elf: Elf<'d>,
    words: HashMap<u64, u16>,
    loops: [Loop; 2],
    last_pc: Option<u64>,
    last_insn: Instruction,
    last_setup: Option<(usize, Loop)>,
    last_step: Option<usize>,
}

impl<'d> LoopBinary<'d> {
    /// A start packet while tracing makes the tracer read the instruction at its address before
    /// it walks there; that read must not step the model.
    fn save(&self) -> Model {
        Model {
            loops: self.loops,
            last_pc: self.last_pc,
            last_insn: self.last_insn,
            last_setup: self.last_setup,
            last_step: self.last_step,
        }
    }

    fn restore(&mut self, m: Model) {
        self.loops = m.loops;
        self.last_pc = m.last_pc;
        self.last_insn = m.last_insn;
        self.last_setup = m.last_setup;
        self.last_step = m.last_step;
    }

    fn halfword(&self, addr: u64) -> Option<u16> {
        self.words.get(&addr).copied()
    }

    fn word(&self, addr: u64) -> Option<u32> {
        let lo = self.halfword(addr)? as u32;
        let hi = self.halfword(addr + 2).unwrap_or(0) as u32;
        Some(lo | (hi << 16))
    }

    /// Forget the loops: a begin of tracing or an interrupt entry.
    fn clear(&mut self) {
        self.loops = [Loop::default(); 2];
        self.last_setup = None;
        self.last_step = None;
        self.last_pc = None;
    }

    /// Apply the effect of the previous instruction, now that its successor is known.
    fn retire_previous(&mut self, next: u64) {
        if let Some((k, lp)) = self.last_setup.take() {
            if next == lp.start {
                self.loops[k] = lp;
            }
        }
        if let Some(k) = self.last_step.take() {
            if next != self.loops[k].start {
                self.loops[k].active = false;
            }
        }
    }
}

impl Binary<Option<instruction::Kind>> for LoopBinary<'_> {
    type Error = riscv_etrace::binary::elf::Error;

    fn get_insn(&mut self, address: u64) -> Result<Instruction, Self::Error> {
        // the tracer asks again for the instruction it stands on (synchronization)
        if self.last_pc == Some(address) {
            return Ok(self.last_insn);
        }
        if self.last_pc.is_some() {
            self.retire_previous(address);
        }
        let insn: Instruction = self.elf.get_insn(address)?;
        let mut shown = insn;
        let raw = self.word(address).unwrap_or(0);
        let control = insn.info.is_some_and(|k| {
            use riscv_etrace::instruction::info::Info;
            k.branch_target().is_some()
                || k.inferable_jump_target().is_some()
                || k.uninferable_jump_target().is_some()
                || k.is_return_from_trap()
        });
        // hardware-loop step: loop 0 first, non-control instructions only
        if !control {
            let step = (0..2).find(|&k| self.loops[k].active && self.loops[k].end == address);
            if let Some(k) = step {
                let off = self.loops[k].start.wrapping_sub(address) as i64 as i16;
                shown = Instruction {
                    size: insn.size,
                    info: Some(instruction::Kind::new_beq(0, 0, off)),
                };
                self.last_step = Some(k);
            }
        }
        // LP.SETUP with pred = 0 and a body of more than one instruction: custom-3, funct3 110
        if (raw & 0x7f) == 0x7b
            && ((raw >> 12) & 7) == 6
            && (raw >> 28) == 0
            && ((raw >> 20) & 0xff) != 2
        {
            let k = ((raw >> 7) & 1) as usize;
            let n = ((raw >> 20) & 0xff) as u64;
            self.last_setup = Some((
                k,
                Loop {
                    active: true,
                    start: address + 4,
                    end: address + 2 * n,
                },
            ));
        }
        self.last_pc = Some(address);
        self.last_insn = shown;
        Ok(shown)
    }
}

struct Args {
    trace: String,
    elf: String,
    log: String,
    expect_lost: Option<u64>,
    quiet: bool,
    ts: bool,
    filter: Option<(u64, u64)>,
    window: bool,
}

fn parse_args() -> Args {
    let mut a = Args {
        trace: String::new(),
        elf: String::new(),
        log: String::new(),
        expect_lost: None,
        quiet: false,
        ts: false,
        filter: None,
        window: false,
    };
    let v: Vec<String> = std::env::args().skip(1).collect();
    let mut i = 0;
    while i < v.len() {
        let val = || {
            v.get(i + 1)
                .cloned()
                .unwrap_or_else(|| fail("missing option value"))
        };
        match v[i].as_str() {
            "--trace" => a.trace = val(),
            "--elf" => a.elf = val(),
            "--log" => a.log = val(),
            "--expect-lost" => a.expect_lost = Some(val().parse().unwrap_or_else(|_| fail("N"))),
            "--quiet" => {
                a.quiet = true;
                i -= 1;
            }
            "--filter" => {
                let p = |s: String| u64::from_str_radix(&s, 16).unwrap_or_else(|_| fail("hex"));
                let lo = p(val());
                let hi = p(v.get(i + 2).cloned().unwrap_or_else(|| fail("missing HI")));
                a.filter = Some((lo, hi));
                i += 1;
            }
            "--window" => {
                a.window = true;
                i -= 1;
            }
            "--ts" => {
                a.ts = true;
                i -= 1;
            }
            o => fail(&format!("unknown option {o}")),
        }
        i += 2;
    }
    if a.trace.is_empty() || a.elf.is_empty() || a.log.is_empty() {
        fail("usage: od_trace_decode --trace FILE --elf FILE --log FILE [--expect-lost N]");
    }
    a
}

fn fail(msg: &str) -> ! {
    eprintln!("od_trace_decode: FAIL: {msg}");
    exit(1)
}

/// Retired pcs of the log (trap = 0), in order.
fn read_log(path: &str) -> Vec<u64> {
    let text = std::fs::read_to_string(path).unwrap_or_else(|e| fail(&format!("{path}: {e}")));
    let mut pcs = Vec::new();
    for (n, line) in text.lines().enumerate() {
        let f: Vec<&str> = line.split_whitespace().collect();
        if f.len() != 9 {
            fail(&format!("{path}:{}: unparsed line", n + 1));
        }
        let hex = |s: &str| {
            u64::from_str_radix(s, 16)
                .unwrap_or_else(|_| fail(&format!("{path}:{}: bad field", n + 1)))
        };
        if hex(f[5]) == 0 {
            pcs.push(hex(f[2]));
            // a jump to itself ends the program (and the decodable trace)
            let insn = hex(f[3]);
            let jump = (insn & 0x7f) == 0x6f || (insn & 0xe003) == 0xa001; // JAL, C.J
            if jump && hex(f[4]) == hex(f[2]) {
                break;
            }
        }
    }
    pcs
}

/// Decoded output: instructions in segments separated by trace-lost markers.
struct Decoded {
    segments: Vec<Vec<u64>>,
    traps: u64,
    interrupts: u64,
    packets: u64,
    payload_bytes: u64,
    lost: u64,
}

fn decode(
    trace: &[u8],
    binary: LoopBinary,
    params: &Parameters,
    split_at_support: bool,
) -> Decoded {
    let mut out = Decoded {
        segments: vec![Vec::new()],
        traps: 0,
        interrupts: 0,
        packets: 0,
        payload_bytes: 0,
        lost: 0,
    };
    let mut decoder = packet::builder().with_params(params).decoder(trace);
    let mut tracer: Tracer<LoopBinary> = tracer::builder()
        .with_binary(binary)
        .with_params(params)
        .build()
        .unwrap_or_else(|e| fail(&format!("tracer set-up: {e:?}")));
    let mut begin_pending = true;
    // the last support packet ended the trace (no support with no_change or trace_lost since)
    let mut after_end = false;
    while decoder.bytes_left() > 0 {
        let before = decoder.bytes_left();
        let pkt: encap::Packet<packet::decoder::Decoder<unit::Reference>> = decoder
            .decode_encap_packet()
            .unwrap_or_else(|e| fail(&format!("packet at byte {}: {e:?}", trace.len() - before)));
        let Some(normal) = pkt.into_normal() else {
            continue;
        };
        out.packets += 1;
        out.payload_bytes += (before - decoder.bytes_left()) as u64;
        let pl: payload::Payload = normal
            .decode_payload()
            .unwrap_or_else(|e| fail(&format!("payload {}: {e:?}", out.packets)));
        if std::env::var_os("OD_TRACE_DEBUG").is_some() {
            eprintln!("payload {}: {pl}", out.packets);
        }
        let mut feed: Vec<payload::Payload> = Vec::new();
        let mut keep_model = false;
        if let payload::Payload::InstructionTrace(payload::InstructionTrace::Synchronization(s)) =
            &pl
        {
            match s {
                sync::Synchronization::Support(sup) => {
                    if sup.qual_status == sync::QualStatus::TraceLost {
                        out.lost += 1;
                    }
                    // every begin of tracing opens a segment; with the address filter a
                    // segment follows each gap in the qualification
                    if sup.qual_status == sync::QualStatus::TraceLost || split_at_support {
                        out.segments.push(Vec::new());
                    }
                    begin_pending = true;
                    after_end = matches!(
                        sup.qual_status,
                        sync::QualStatus::EndedRep | sync::QualStatus::EndedNtr
                    );
                    feed.push(pl.clone());
                }
                sync::Synchronization::Start(st) => {
                    if begin_pending {
                        // a start right after the end of tracing resynchronizes after an
                        // instruction whose successor the model did not give: learned as
                        // loop 0 from the start address back to that instruction
                        let end = tracer.binary().last_pc;
                        tracer.binary_mut().clear();
                        if let (true, Some(end)) = (after_end && end != Some(st.address), end) {
                            tracer.binary_mut().loops[0] = Loop {
                                active: true,
                                start: st.address,
                                end,
                            };
                        }
                        begin_pending = false;
                        after_end = false;
                    } else {
                        keep_model = true;
                    }
                    feed.push(pl.clone());
                }
                sync::Synchronization::Trap(t) if t.info.is_interrupt() && t.thaddr => {
                    out.interrupts += 1;
                    tracer.binary_mut().clear();
                    let sup = sync::Support {
                        ienable: true,
                        encoder_mode: sync::EncoderMode::BranchTrace,
                        qual_status: sync::QualStatus::EndedRep,
                        ioptions: Default::default(),
                        denable: false,
                        dloss: false,
                        doptions: Default::default(),
                    };
                    let start = sync::Start {
                        branch: t.branch,
                        ctx: t.ctx,
                        address: t.address,
                    };
                    let s1: payload::InstructionTrace = sync::Synchronization::from(sup).into();
                    let s2: payload::InstructionTrace = start.into();
                    feed.push(s1.into());
                    feed.push(s2.into());
                }
                _ => feed.push(pl.clone()),
            }
        } else {
            feed.push(pl.clone());
        }
        for p in feed {
            let model = tracer.binary().save();
            tracer
                .process_payload(&p)
                .unwrap_or_else(|e| fail(&format!("payload {} ({p}): {e:?}", out.packets)));
            if keep_model {
                tracer.binary_mut().restore(model);
            }
            for it in tracer.by_ref() {
                let it =
                    it.unwrap_or_else(|e| fail(&format!("after payload {}: {e:?}", out.packets)));
                if std::env::var_os("OD_TRACE_DEBUG").is_some() {
                    eprintln!("  item {:#x}", it.pc());
                }
                match it.kind() {
                    item::Kind::Regular(_) => out.segments.last_mut().unwrap().push(it.pc()),
                    item::Kind::Trap(_) => out.traps += 1,
                    item::Kind::Context(_) => {}
                }
            }
        }
    }
    out
}

/// Position after the segment if it matches the log from a start at or after `from`.
fn place(seg: &[u64], log: &[u64], from: usize, exact_start: bool) -> Option<usize> {
    if seg.is_empty() {
        return Some(from);
    }
    let last = if exact_start {
        from
    } else {
        log.len().saturating_sub(seg.len())
    };
    if from + seg.len() > log.len() {
        return None;
    }
    (from..=last.min(log.len() - seg.len()))
        .find(|&j| log[j..j + seg.len()] == *seg)
        .map(|j| j + seg.len())
}

fn main() {
    let args = parse_args();
    let elf_data = std::fs::read(&args.elf).unwrap_or_else(|e| fail(&format!("{}: {e}", args.elf)));
    let trace =
        std::fs::read(&args.trace).unwrap_or_else(|e| fail(&format!("{}: {e}", args.trace)));
    let log = read_log(&args.log);

    let parsed = elf::ElfBytes::<elf::endian::LittleEndian>::minimal_parse(&elf_data)
        .unwrap_or_else(|e| fail(&format!("ELF: {e}")));
    let mut words = HashMap::new();
    for ph in parsed.segments().into_iter().flat_map(|s| s.iter()) {
        if ph.p_type == elf::abi::PT_LOAD && ph.p_flags & elf::abi::PF_X != 0 {
            let data = parsed
                .segment_data(&ph)
                .unwrap_or_else(|e| fail(&format!("ELF: {e}")));
            for (i, c) in data.chunks(2).enumerate() {
                let h = c[0] as u16 | ((*c.get(1).unwrap_or(&0) as u16) << 8);
                words.insert(ph.p_vaddr + 2 * i as u64, h);
            }
        }
    }
    let elf = Elf::new(parsed).unwrap_or_else(|e| fail(&format!("ELF: {e:?}")));
    let binary = LoopBinary {
        elf,
        words,
        loops: [Loop::default(); 2],
        last_pc: None,
        last_insn: instruction::UNCOMPRESSED,
        last_setup: None,
        last_step: None,
    };
    let mut params = Parameters::default();
    params.ecause_width_p = core::num::NonZeroU8::new(7).unwrap();
    if args.ts {
        params.notime_p = false;
        params.time_width_p = core::num::NonZeroU8::new(32).unwrap();
    }

    let d = decode(&trace, binary, &params, args.filter.is_some());
    if args.window {
        // traced between a start and a stop: runs of the log (one without overflow), in order,
        // not all of it
        let mut pos = 0usize;
        let mut n = 0usize;
        for seg in d.segments.iter().filter(|s| !s.is_empty()) {
            match place(seg, &log, pos, false) {
                Some(p) => pos = p,
                None => fail(&format!("a traced run of {} is not in the log", seg.len())),
            }
            n += seg.len();
        }
        if n == 0 || n >= log.len() {
            fail(&format!("{n} instructions traced between start and stop"));
        }
        println!(
            "od_trace_decode: PASS: {} retired, {n} decoded between start and stop ({} \
             overflow markers), {} packets, {} bytes",
            log.len(),
            d.lost,
            d.packets,
            d.payload_bytes
        );
        return;
    }
    if let Some((lo, hi)) = args.filter {
        // filtered trace: the instructions in [lo, hi), each segment a run of them in the log
        let inside: Vec<u64> = log
            .iter()
            .copied()
            .filter(|p| (lo..hi).contains(p))
            .collect();
        let mut pos = 0usize;
        let mut n = 0usize;
        for seg in d.segments.iter().filter(|s| !s.is_empty()) {
            if let Some(p) = seg.iter().find(|p| !(lo..hi).contains(*p)) {
                fail(&format!("decoded {p:#x} outside the filter range"));
            }
            match place(seg, &inside, pos, false) {
                Some(p) => pos = p,
                None => fail(&format!("filtered segment at {pos} is not in the log")),
            }
            n += seg.len();
        }
        // every instruction in the range is traced, unless an overflow dropped some
        if (d.lost == 0 && n != inside.len()) || n > inside.len() {
            fail(&format!(
                "{n} instructions decoded, {} in the filter range, {} overflows",
                inside.len(),
                d.lost
            ));
        }
        println!(
            "od_trace_decode: PASS: {} retired, {} in the filter range, {n} decoded ({} \
             segments, 0 overflow markers), {} packets, {} bytes",
            log.len(),
            inside.len(),
            d.segments.len(),
            d.packets,
            d.payload_bytes
        );
        return;
    }
    let decoded: usize = d.segments.iter().map(|s| s.len()).sum();

    // compare: the first segment from the log's start, each later one after a gap
    let mut pos = 0usize;
    for (n, seg) in d.segments.iter().enumerate() {
        // a resumption at the program's final jump to itself repeats that instruction only
        if n > 0 && !seg.is_empty() && log.last().is_some_and(|l| seg.iter().all(|p| p == l)) {
            pos = log.len();
            continue;
        }
        match place(seg, &log, pos, n == 0) {
            Some(p) => pos = p,
            None => {
                let k = seg
                    .iter()
                    .zip(&log[pos.min(log.len())..])
                    .take_while(|(a, b)| a == b)
                    .count();
                fail(&format!(
                    "segment {n} ({} instructions) does not continue the log at {pos}; first \
                     difference at {}: decoded {:#x}, log {:#x}",
                    seg.len(),
                    pos + k,
                    seg.get(k).copied().unwrap_or(0),
                    log.get(pos + k).copied().unwrap_or(0)
                ))
            }
        }
    }
    // an overflow with no later instruction to resume at leaves no marker: the trace ends early
    let trailing_loss = args.expect_lost == Some(d.lost + 1) && pos != log.len();
    if pos != log.len() && !trailing_loss {
        fail(&format!(
            "decoded sequence ends at instruction {pos} of {} ({} overflow markers)",
            log.len(),
            d.lost
        ));
    }
    if let Some(n) = args.expect_lost {
        if n != d.lost && !trailing_loss {
            fail(&format!(
                "{} overflow markers decoded, {n} overflow events counted",
                d.lost
            ));
        }
    }
    let bits = 8 * d.payload_bytes;
    println!(
        "od_trace_decode: PASS: {} retired, {} decoded ({} segments, {} overflow markers), \
         {} traps ({} interrupts), {} packets, {} bytes, {:.4} bits/instruction",
        log.len(),
        decoded,
        d.segments.len(),
        d.lost,
        d.traps,
        d.interrupts,
        d.packets,
        d.payload_bytes,
        bits as f64 / log.len().max(1) as f64
    );
    let _ = args.quiet;
}
