# Menkent-RDC

Menkent-RDC is a digital read/write channel for nearline hard disk drives, written in SystemVerilog.

## Test command

```
make ci
```
