#!/usr/bin/env python3
import step

step.prove("M26")
